// Unit test of ly_uci with a stand-in LLR fetch, record store, UCI memory and completion queries
module tb_uci_top;
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
  import ly_uci_pkg::uci_cursor_t;

  localparam longint WATCHDOG = 500_000;
  localparam int ERRORS_MAX = 20;
  localparam int DRAIN_CYCLES = 50_000;
  localparam int LANES_W = LLRS_PER_CYCLE * CH_W;
  localparam int TAGS = 32;
  localparam int RELEASE_CYCLES = 4;
  localparam int ABORT_HOLD_CYCLES = 30;

  bit trace = 1'b0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;

  task automatic fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    failures++;
  endtask

  // Cases
  typedef struct {
    int tag;
    int ue;
    bit uci;
    int layers;
    int qm;
    int c;
    longint unsigned llr_addr;
    longint unsigned out_addr;
    int area_bytes;
    bit complete;
    int grid_first;
    int grid_beats;
    int area_first;
    int span_first;
    int span_count;
    logic [15:0][31:0] words;
  } job_t;

  typedef struct {
    int job;
    int cb;
    int e;
    bit reload;
    bit err;
    int abort_after;
    bit drop;
    bit withdrawn;
    int start;
    int words;
    int fetch_first;
    int fetch_count;
    int err_first;
    int err_count;
    int llr_first;
  } block_t;

  typedef struct {
    int first;
    int last;
    int kind;
  } span_t;

  typedef struct {
    logic [LANES_W-1:0] llr;
    int count;
    bit first;
    bit last;
    bit err;
  } plain_t;

  typedef struct {
    int lat_min;
    int lat_max;
    int fetch_pct;
    int in_gap_pct;
    int out_pct;
    int aw_pct;
    int w_pct;
    int b_lat;
    int wr_err_permille;
    int slots;
    bit rate;
    bit wr_err_want;
  } knobs_t;

  string section_name;
  bit section_alone;
  knobs_t knobs;
  job_t jobs[$];
  block_t blocks[$];
  logic [LANES_W-1:0] grid_words[$];
  logic [255:0] area_words[$];
  span_t spans[$];
  int fetch_beats_list[$];
  int error_beats[$];
  logic [LANES_W-1:0] llr_words[$];
  plain_t plain_beats[$];
  int plain_first[$];

  // DUT
  ly_walk_if walk ();
  ly_llr_if llr_in ();
  ly_llr_if llr_out ();
  ly_ctl_if ctl ();
  ly_ucirec_if rec ();
  ly_cursor_if start_cursor ();
  ly_ucitag_if tag ();
  ly_wr_if wr ();
  ly_stat_if stat ();

  ly_uci u_uci (
      .clk(clk),
      .rst_n(rst_n),
      .walk(walk),
      .llr_in(llr_in),
      .llr_out(llr_out),
      .ctl(ctl),
      .rec(rec),
      .start_cursor(start_cursor),
      .tag(tag),
      .wr(wr),
      .stat(stat)
  );

  // Run state of the section's blocks, by dispatch index
  bit running = 1'b0;
  int blk_buffer[];
  int blk_commands[];
  int blk_fetched[];
  bit blk_dispatched[];
  bit blk_taken[];
  bit blk_aborted[];
  bit blk_cursor[];
  bit blk_sent[];
  bit blk_done[];
  int blk_out_word[];
  uci_cursor_t saved_cursor[int];
  bit job_write_err[];
  bit job_queried[];
  int job_blocks_left[];

  function automatic int cursor_key(int job, int cb);
    return job * 256 + cb;
  endfunction

  function automatic cb_t cb_of(int index);
    cb_t cb;
    block_t item;
    job_t job;
    item = blocks[index];
    job = jobs[item.job];
    cb = '0;
    cb.tag = TAG_W'(job.tag);
    cb.ue = UE_W'(job.ue);
    cb.cb = C_W'(item.cb);
    cb.last = item.cb == job.c - 1;
    cb.reload = item.reload;
    cb.uci = job.uci;
    cb.qm = 4'(job.qm);
    cb.layers = 3'(job.layers);
    cb.c = C_W'(job.c);
    cb.e = E_W'(item.e);
    cb.e_max = E_W'(item.e);
    cb.llr_addr = ADDR_W'(job.llr_addr);
    cb.sb_format = 1'b0;
    return cb;
  endfunction

  // Record store, one cycle behind the read. Between reads it shows noise.
  uci_record_t records[TAGS];
  bit record_live[TAGS];

  always @(posedge clk) begin
    if (rst_n && rec.rd_valid) begin
      if (!record_live[int'(rec.rd_tag)%TAGS]) fail($sformatf("record read for tag %0d, which has no UCI job", rec.rd_tag));
      rec.rd_record <= records[int'(rec.rd_tag)%TAGS];
    end else begin
      rec.rd_record <= uci_record_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  end

  // Dispatch, walk requests and staging buffers. A buffer comes back a few
  // cycles after its block's last LLR beat, later for a stopped block, and a
  // UE has one block in flight at a time.
  int dispatch_next = 0;
  int issue_q[$];
  int request_q[$];
  int request_current = -1;
  bit buffer_busy[STAGE_BUFFERS];
  int buffer_release[STAGE_BUFFERS];
  int ue_busy[UES];
  logic abort_level[STAGE_BUFFERS];

  always_comb for (int b = 0; b < STAGE_BUFFERS; b++) ctl.abort_stage[b] = abort_level[b];

  always @(posedge clk) begin
    if (!rst_n) begin
      walk.req_valid  <= 1'b0;
      request_current <= -1;
    end else begin
      if (walk.req_valid && walk.req_ready) begin
        if (trace) $display("trace %0d: request of block %0d taken", cycle, request_current);
        blk_taken[request_current] = 1'b1;
        void'(request_q.pop_front());
      end

      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (buffer_release[b] > 0) begin
          buffer_release[b]--;
          if (buffer_release[b] == 0) begin
            buffer_busy[b] = 1'b0;
            abort_level[b] <= 1'b0;
          end
        end
      end

      if (running && dispatch_next < blocks.size()) begin
        int ue;
        int free;
        ue   = jobs[blocks[dispatch_next].job].ue;
        free = -1;
        for (int b = STAGE_BUFFERS - 1; b >= 0; b--) if (!buffer_busy[b]) free = b;
        if (free >= 0 && ue_busy[ue] == 0) begin
          buffer_busy[free] = 1'b1;
          ue_busy[ue]++;
          blk_buffer[dispatch_next] = free;
          blk_dispatched[dispatch_next] = 1'b1;
          issue_q.push_back(dispatch_next);
          if (jobs[blocks[dispatch_next].job].uci && !blocks[dispatch_next].withdrawn) request_q.push_back(dispatch_next);
          if (trace)
            $display(
                "trace %0d: block %0d (job %0d cb %0d) dispatched on buffer %0d",
                cycle,
                dispatch_next,
                blocks[dispatch_next].job,
                blocks[dispatch_next].cb,
                free
            );
          dispatch_next++;
        end
      end

      if (request_q.size() > 0) begin
        int index;
        index = request_q[0];
        walk.req_valid <= 1'b1;
        walk.req_cb <= cb_of(index);
        walk.req_buffer <= BUF_W'(blk_buffer[index]);
        if (blocks[index].reload) begin
          int key;
          key = cursor_key(blocks[index].job, blocks[index].cb);
          if (saved_cursor.exists(key)) walk.req_cursor <= saved_cursor[key];
          else fail($sformatf("reload of job %0d block %0d without a start cursor", blocks[index].job, blocks[index].cb));
        end else if (request_current != index) begin
          walk.req_cursor <= uci_cursor_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        end
        request_current <= index;
      end else begin
        walk.req_valid <= 1'b0;
      end
    end
  end

  // Stand-in LLR fetch: takes the walker's commands for the block at the head
  // of the issue order, returns memory beats in order after a random latency,
  // and stops a block by the deadline after a set number of commands
  typedef struct {
    int block;
    logic [LANES_W-1:0] llr;
    int count;
    bit last;
    bit err;
    bit burst_end;
    bit tail;
    bit plain_first;
    longint ready_at;
  } ret_t;

  ret_t returns[$];
  longint last_ready_at = 0;
  int outstanding = 0;
  bit in_busy = 1'b0;
  ret_t in_current;
  int stall_cycles = 0;
  int back_to_back = 0;
  longint in_last_cycle = -2;
  int pass_blocks = 0;
  int withdrawn_tails = 0;
  int withdrawn_held = 0;

  function automatic bit beat_errs(int index, int beat);
    for (int i = 0; i < blocks[index].err_count; i++) if (error_beats[blocks[index].err_first+i] == beat) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint ready_time();
    longint at;
    at = cycle + knobs.lat_min + ($urandom % (knobs.lat_max - knobs.lat_min + 1));
    if (at < last_ready_at) at = last_ready_at;
    last_ready_at = at;
    return at;
  endfunction

  task automatic take_command(int index);
    block_t item;
    job_t job;
    int first;
    int count;
    longint at;
    longint unsigned addr;
    item  = blocks[index];
    job   = jobs[item.job];
    first = int'(walk.fetch_beat);
    count = int'(walk.fetch_beats);
    if (trace) $display("trace %0d: block %0d command beat %0d, %0d beats, last %0b", cycle, index, first, count, walk.fetch_last);
    addr = (job.llr_addr & ~longint'(31)) + 32 * longint'(first);
    if (count < 1 || count > BURST_MAX) fail($sformatf("block %0d: command of %0d beats", index, count));
    if ((addr % 4096) + 32 * count > 4096) fail($sformatf("block %0d: command at beat %0d of %0d beats crosses 4 KB", index, first, count));
    for (int i = 0; i < count; i++) begin
      int k;
      k = blk_fetched[index] + i;
      if (k >= item.fetch_count) begin
        fail($sformatf("block %0d (job %0d cb %0d): beat %0d fetched past the %0d expected", index, item.job, item.cb, first + i, item.fetch_count));
        break;
      end
      if (fetch_beats_list[item.fetch_first+k] != first + i) begin
        fail($sformatf(
             "block %0d (job %0d cb %0d%s): fetch %0d is beat %0d, beat %0d expected",
             index,
             item.job,
             item.cb,
             item.reload ? ", reload" : "",
             k,
             first + i,
             fetch_beats_list[item.fetch_first+k]
             ));
        break;
      end
    end
    blk_fetched[index] += count;
    blk_commands[index]++;
    if (walk.fetch_last && blk_fetched[index] != item.fetch_count)
      fail($sformatf("block %0d (job %0d cb %0d): last command after %0d of %0d beats", index, item.job, item.cb, blk_fetched[index], item.fetch_count
           ));
    at = ready_time();
    for (int i = 0; i < count; i++) begin
      ret_t beat;
      int   grid_beat;
      grid_beat = first + i;
      beat.block = index;
      beat.count = LLRS_PER_CYCLE;
      beat.err = beat_errs(index, grid_beat);
      beat.llr = (beat.err || grid_beat >= job.grid_beats || grid_beat < 0) ? '0 : grid_words[job.grid_first+grid_beat];
      beat.last = walk.fetch_last && i == count - 1;
      beat.burst_end = i == count - 1;
      beat.tail = 1'b0;
      beat.plain_first = 1'b0;
      beat.ready_at = at;
      returns.push_back(beat);
    end
    outstanding++;
  endtask

  task automatic issue_plain(int index);
    int n;
    longint at;
    n = blocks[index].fetch_count;
    for (int i = 0; i < n; i++) begin
      ret_t   beat;
      plain_t p;
      if (i % BURST_MAX == 0) at = ready_time();
      p = plain_beats[blocks[index].fetch_first+i];
      beat.block = index;
      beat.llr = p.llr;
      beat.count = p.count;
      beat.last = p.last;
      beat.err = p.err;
      beat.burst_end = i % BURST_MAX == BURST_MAX - 1 || i == n - 1;
      beat.tail = 1'b0;
      beat.plain_first = p.first;
      beat.ready_at = at;
      returns.push_back(beat);
      if (beat.burst_end) outstanding++;
    end
  endtask

  task automatic stop_block(int index);
    ret_t beat;
    if (blocks[index].drop) begin
      ret_t kept[$];
      foreach (returns[i]) if (returns[i].block != index) kept.push_back(returns[i]);
      foreach (returns[i]) if (returns[i].block == index && returns[i].burst_end) outstanding--;
      returns = kept;
    end
    beat.block = index;
    beat.llr = '0;
    beat.count = 0;
    beat.last = 1'b1;
    beat.err = 1'b1;
    beat.burst_end = 1'b0;
    beat.tail = 1'b1;
    beat.plain_first = 1'b0;
    beat.ready_at = cycle;
    returns.push_back(beat);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      walk.fetch_ready <= 1'b0;
      llr_in.valid <= 1'b0;
      in_busy = 1'b0;
    end else begin
      int head;
      bit stopping;

      // Commands
      if (walk.fetch_valid && walk.fetch_ready) begin
        if (issue_q.size() == 0 || !jobs[blocks[issue_q[0]].job].uci || !blk_taken[issue_q[0]]) begin
          fail("fetch command without a walk request at the head");
        end else begin
          head = issue_q[0];
          take_command(head);
          if (walk.fetch_last) void'(issue_q.pop_front());
        end
      end

      // Deadline stop once the set number of commands has been taken. The
      // walker still sees the stopped block at the head in the stop's cycle,
      // so no command is taken then.
      stopping = 1'b0;
      if (issue_q.size() > 0) begin
        head = issue_q[0];
        if ((blocks[head].withdrawn || (blocks[head].abort_after > 0 && blk_commands[head] >= blocks[head].abort_after)) && !blk_aborted[head]) begin
          if (trace) $display("trace %0d: deadline stop of block %0d on buffer %0d", cycle, head, blk_buffer[head]);
          blk_aborted[head] = 1'b1;
          stopping = 1'b1;
          abort_level[blk_buffer[head]] <= 1'b1;
          void'(issue_q.pop_front());
          stop_block(head);
        end
      end

      // Reads of blocks without UCI come from the loader itself
      if (issue_q.size() > 0 && !jobs[blocks[issue_q[0]].job].uci && outstanding < knobs.slots) begin
        issue_plain(issue_q[0]);
        void'(issue_q.pop_front());
      end

      walk.fetch_ready <= 1'b0;
      if (issue_q.size() > 0) begin
        head = issue_q[0];
        if (jobs[blocks[head].job].uci && blk_taken[head] && !stopping && outstanding < knobs.slots && int'($urandom % 100) < knobs.fetch_pct)
          walk.fetch_ready <= 1'b1;
      end

      // Returned beats
      if (llr_in.valid && !llr_in.ready) stall_cycles++;
      if (llr_in.valid && llr_in.ready) begin
        if (llr_in.first && in_last_cycle == cycle - 1) back_to_back++;
        if (llr_in.last) in_last_cycle = cycle;
        if (in_current.burst_end) outstanding--;
        if (in_current.tail && blocks[in_current.block].withdrawn) begin
          withdrawn_tails++;
          if (u_uci.blocks != '0) withdrawn_held++;
        end
        in_busy = 1'b0;
      end
      if (!in_busy && returns.size() > 0 && returns[0].ready_at <= cycle && int'($urandom % 100) >= knobs.in_gap_pct) begin
        ret_t beat;
        int   index;
        beat = returns.pop_front();
        index = beat.block;
        in_current = beat;
        in_busy = 1'b1;
        llr_in.valid <= 1'b1;
        llr_in.cb <= cb_of(index);
        // The LLR fetch sends the tail of a block whose walk request it
        // withdrew as one without UCI, because ly_uci holds nothing of it
        if (blocks[index].withdrawn) llr_in.cb.uci <= 1'b0;
        llr_in.buffer <= BUF_W'(blk_buffer[index]);
        llr_in.llr <= beat.llr;
        llr_in.count <= beat.count;
        llr_in.last <= beat.last;
        llr_in.err <= beat.err;
        llr_in.first <= jobs[blocks[index].job].uci ? !blk_sent[index] : beat.plain_first;
        blk_sent[index] = 1'b1;
      end else if (!in_busy) begin
        llr_in.valid <= 1'b0;
      end
    end
  end

  // Start cursors: one pulse per fresh UCI block, on its own buffer, after its
  // request and before its last LLR leaves
  function automatic int cursor_owner(int buffer);
    for (int i = 0; i < blocks.size(); i++) begin
      if (blk_dispatched[i] && !blk_done[i] && blk_buffer[i] == buffer && jobs[blocks[i].job].uci) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && start_cursor.valid) begin
      int index;
      index = cursor_owner(int'(start_cursor.buffer));
      if (index < 0) begin
        fail($sformatf("start cursor on buffer %0d, which holds no UCI block", start_cursor.buffer));
      end else if (blocks[index].reload) begin
        fail($sformatf("start cursor for the reload of job %0d block %0d", blocks[index].job, blocks[index].cb));
      end else if (blk_cursor[index]) begin
        fail($sformatf("second start cursor for job %0d block %0d", blocks[index].job, blocks[index].cb));
      end else if (!blk_taken[index] && !(walk.req_valid && walk.req_ready && request_current == index)) begin
        fail($sformatf("start cursor for job %0d block %0d before its request", blocks[index].job, blocks[index].cb));
      end else begin
        uci_cursor_t got;
        job_t job;
        longint position;
        got = start_cursor.cursor;
        job = jobs[blocks[index].job];
        blk_cursor[index] = 1'b1;
        saved_cursor[cursor_key(blocks[index].job, blocks[index].cb)] = got;
        position = 32 * longint'(got.beat) + longint'(got.offset) - longint'(got.origin);
        if (int'(got.origin) != int'(job.llr_addr % 32))
          fail($sformatf(
               "job %0d block %0d: cursor origin %0d, grid starts at byte %0d", blocks[index].job, blocks[index].cb, got.origin, job.llr_addr % 32));
        if (position != blocks[index].start)
          fail($sformatf(
               "job %0d block %0d: start cursor at grid byte %0d, %0d expected", blocks[index].job, blocks[index].cb, position, blocks[index].start));
        if (blocks[index].cb == 0) begin
          uci_cursor_t fresh;
          fresh = ly_uci_pkg::cursor_at_start(records[job.tag], ly_uci_pkg::BYTE_W'(job.llr_addr % 32));
          if (got != fresh) fail($sformatf("job %0d block 0: start cursor %h, %h expected", blocks[index].job, got, fresh));
        end
      end
    end
  end

  // LLRs to rate recovery
  int out_block = 0;
  int out_beats = 0;
  longint out_first_cycle = -1;
  longint out_last_cycle = 0;
  int query_q[$];

  task automatic block_done(int index);
    job_t job;
    blk_done[index] = 1'b1;
    buffer_release[blk_buffer[index]] = blk_aborted[index] ? ABORT_HOLD_CYCLES : RELEASE_CYCLES;
    job = jobs[blocks[index].job];
    ue_busy[job.ue]--;
    job_blocks_left[blocks[index].job]--;
    if (job_blocks_left[blocks[index].job] == 0 && job.uci) query_q.push_back(blocks[index].job);
    if (jobs[blocks[index].job].uci && !blocks[index].reload && !blocks[index].withdrawn && !blk_cursor[index] &&
        !(start_cursor.valid && int'(start_cursor.buffer) == blk_buffer[index]))
      fail($sformatf("job %0d block %0d left without a start cursor", blocks[index].job, blocks[index].cb));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_out.ready <= 1'b0;
    end else begin
      llr_out.ready <= int'($urandom % 100) < knobs.out_pct;
      if (llr_out.valid && llr_out.ready) begin
        out_beats++;
        if (out_first_cycle < 0) out_first_cycle = cycle;
        out_last_cycle = cycle;
        if (out_block >= blocks.size() || !running) begin
          fail("LLR beat after the last block");
        end else begin
          block_t item;
          job_t job;
          int word;
          int expect_count;
          item = blocks[out_block];
          job  = jobs[item.job];
          word = blk_out_word[out_block];
          if (int'(llr_out.cb.tag) != job.tag || int'(llr_out.cb.cb) != item.cb || llr_out.cb.reload != item.reload ||
              llr_out.cb.uci != (job.uci && !item.withdrawn) ||
              int'(llr_out.buffer) != blk_buffer[out_block])
            fail($sformatf(
                 "block %0d beat %0d: tag %0d cb %0d reload %0b buffer %0d, job %0d cb %0d reload %0b buffer %0d expected",
                 out_block,
                 word,
                 llr_out.cb.tag,
                 llr_out.cb.cb,
                 llr_out.cb.reload,
                 llr_out.buffer,
                 job.tag,
                 item.cb,
                 item.reload,
                 blk_buffer[out_block]
                 ));
          if (!job.uci) begin
            plain_t p;
            p = plain_beats[item.fetch_first+word];
            if (int'(llr_out.count) != p.count || llr_out.first != p.first || llr_out.last != p.last || llr_out.err != p.err)
              fail($sformatf(
                   "pass-through block %0d beat %0d: count %0d first %0b last %0b err %0b, sent %0d %0b %0b %0b",
                   out_block,
                   word,
                   llr_out.count,
                   llr_out.first,
                   llr_out.last,
                   llr_out.err,
                   p.count,
                   p.first,
                   p.last,
                   p.err
                   ));
            for (int j = 0; j < p.count; j++)
            if (llr_out.llr[j] != p.llr[CH_W*j+:CH_W]) begin
              fail($sformatf("pass-through block %0d beat %0d LLR %0d changed", out_block, word, j));
              break;
            end
          end else begin
            logic [LANES_W-1:0] want;
            bit stopped_end;
            stopped_end = (item.abort_after > 0 || item.withdrawn) && llr_out.last;
            expect_count = (word == item.words - 1) ? item.e - 32 * word : 32;
            want = word < item.words ? llr_words[item.llr_first+word] : '0;
            if (word >= item.words) fail($sformatf("job %0d block %0d: beat %0d past its %0d", item.job, item.cb, word, item.words));
            if (!stopped_end && int'(llr_out.count) != expect_count)
              fail($sformatf("job %0d block %0d beat %0d: %0d LLRs, %0d expected", item.job, item.cb, word, llr_out.count, expect_count));
            if (stopped_end && int'(llr_out.count) > expect_count)
              fail($sformatf(
                   "job %0d stopped block %0d beat %0d: %0d LLRs, at most %0d expected", item.job, item.cb, word, llr_out.count, expect_count));
            for (int j = 0; j < int'(llr_out.count) && j < 32; j++) begin
              logic signed [CH_W-1:0] got_llr;
              logic signed [CH_W-1:0] want_llr;
              got_llr  = llr_out.llr[j];
              want_llr = want[CH_W*j+:CH_W];
              if (got_llr != want_llr) begin
                fail($sformatf(
                     "job %0d block %0d%s beat %0d LLR %0d: %0d, %0d expected",
                     item.job,
                     item.cb,
                     item.reload ? " (reload)" : "",
                     word,
                     j,
                     got_llr,
                     want_llr
                     ));
                break;
              end
            end
            if (llr_out.first != (word == 0)) fail($sformatf("job %0d block %0d beat %0d: first %0b", item.job, item.cb, word, llr_out.first));
            if (!stopped_end && llr_out.last != (word == item.words - 1))
              fail($sformatf("job %0d block %0d beat %0d of %0d: last %0b", item.job, item.cb, word, item.words, llr_out.last));
            if (!llr_out.last && llr_out.err) fail($sformatf("job %0d block %0d beat %0d: err before the last beat", item.job, item.cb, word));
            if (llr_out.last && !stopped_end && llr_out.err != item.err)
              fail($sformatf("job %0d block %0d: err %0b on the last beat, %0b expected", item.job, item.cb, llr_out.err, item.err));
            if (stopped_end && !llr_out.err) fail($sformatf("job %0d block %0d stopped by the deadline ends without err", item.job, item.cb));
            if (llr_out.last && (item.abort_after > 0 || item.withdrawn) && !blk_aborted[out_block])
              fail($sformatf("job %0d block %0d ends before its deadline stop", item.job, item.cb));
          end
          blk_out_word[out_block]++;
          if (trace && llr_out.last) $display("trace %0d: block %0d out, %0d beats", cycle, out_block, blk_out_word[out_block]);
          if (llr_out.last) begin
            block_done(out_block);
            out_block++;
          end
        end
      end
    end
  end

  // Outputs held while they wait for ready
  logic held_out_valid = 1'b0;
  logic [LANES_W-1:0] held_out_llr;
  logic [$clog2(LLRS_PER_CYCLE+1)-1:0] held_out_count;
  logic held_out_last;
  logic held_aw_valid = 1'b0;
  logic [ADDR_W-1:0] held_aw_addr;
  logic held_w_valid = 1'b0;
  logic [DATA_W-1:0] held_w_data;
  logic [STRB_W-1:0] held_w_strb;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_out_valid && (!llr_out.valid || llr_out.llr != held_out_llr || llr_out.count != held_out_count || llr_out.last != held_out_last))
        fail("LLR output beat changed or dropped before it was taken");
      if (held_aw_valid && (!wr.aw_valid || wr.aw_addr != held_aw_addr)) fail("UCI AW changed or dropped before it was taken");
      if (held_w_valid && (!wr.w_valid || wr.w_data != held_w_data || wr.w_strb != held_w_strb))
        fail("UCI W beat changed or dropped before it was taken");
      held_out_valid <= llr_out.valid && !llr_out.ready;
      held_out_llr <= llr_out.llr;
      held_out_count <= llr_out.count;
      held_out_last <= llr_out.last;
      held_aw_valid <= wr.aw_valid && !wr.aw_ready;
      held_aw_addr <= wr.aw_addr;
      held_w_valid <= wr.w_valid && !wr.w_ready;
      held_w_data <= wr.w_data;
      held_w_strb <= wr.w_strb;
    end
  end

  // UCI memory: random AW, W and B timing, error responses by chance
  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    bit err;
  } burst_t;

  typedef struct {
    longint due;
    bit err;
    longint unsigned addr;
  } resp_t;

  burst_t aw_q[$];
  resp_t b_q[$];
  int written[longint unsigned];
  logic [7:0] written_value[longint unsigned];
  int bursts = 0;
  int write_errors = 0;
  int error_events = 0;

  function automatic int area_of(longint unsigned addr);
    foreach (jobs[j]) if (jobs[j].uci && addr >= jobs[j].out_addr && addr < jobs[j].out_addr + jobs[j].area_bytes) return j;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_ready <= 1'b0;
      wr.w_ready <= 1'b0;
      wr.b_valid <= 1'b0;
      wr.b_err <= 1'b0;
    end else begin
      if (stat.ev_uci_write_err) error_events++;

      if (wr.aw_valid && wr.aw_ready) begin
        burst_t item;
        item.addr = longint'(wr.aw_addr);
        item.len  = int'(wr.aw_len) + 1;
        item.beat = 0;
        item.err  = int'($urandom % 1000) < knobs.wr_err_permille;
        if (item.addr % 32 != 0) fail($sformatf("UCI burst at %h, not beat aligned", item.addr));
        if (item.len > BURST_MAX) fail($sformatf("UCI burst of %0d beats", item.len));
        if ((item.addr % 4096) + 32 * item.len > 4096) fail($sformatf("UCI burst at %h of %0d beats crosses 4 KB", item.addr, item.len));
        aw_q.push_back(item);
        bursts++;
      end

      if (wr.w_valid && wr.w_ready) begin
        if (aw_q.size() == 0) begin
          fail("UCI W beat without an address");
        end else begin
          longint unsigned beat_addr;
          beat_addr = aw_q[0].addr + 32 * aw_q[0].beat;
          for (int b = 0; b < 32; b++) begin
            if (wr.w_strb[b]) begin
              longint unsigned byte_addr;
              int j;
              byte_addr = beat_addr + b;
              j = area_of(byte_addr);
              if (j < 0) fail($sformatf("UCI byte written at %h, outside every area", byte_addr));
              else if (job_queried[j]) fail($sformatf("UCI byte written at %h after job %0d drained", byte_addr, j));
              if (j >= 0 && aw_q[0].err) job_write_err[j] = 1'b1;
              if (written.exists(byte_addr)) written[byte_addr]++;
              else written[byte_addr] = 1;
              written_value[byte_addr] = wr.w_data[8*b+:8];
            end
          end
          if (wr.w_last != (aw_q[0].beat == aw_q[0].len - 1)) fail($sformatf("W last %0b on beat %0d of %0d", wr.w_last, aw_q[0].beat, aw_q[0].len));
          if (aw_q[0].beat == aw_q[0].len - 1) begin
            resp_t  resp;
            burst_t done;
            done = aw_q.pop_front();
            resp.due = cycle + 1 + ($urandom % (knobs.b_lat + 1));
            resp.err = done.err;
            resp.addr = done.addr;
            if (b_q.size() > 0 && b_q[b_q.size()-1].due > resp.due) resp.due = b_q[b_q.size()-1].due;
            b_q.push_back(resp);
          end else begin
            aw_q[0].beat++;
          end
        end
      end

      wr.b_valid <= 1'b0;
      wr.b_err   <= 1'b0;
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        resp_t resp;
        resp = b_q.pop_front();
        wr.b_valid <= 1'b1;
        wr.b_err   <= resp.err;
        if (resp.err) write_errors++;
      end

      wr.aw_ready <= int'($urandom % 100) < knobs.aw_pct;
      wr.w_ready  <= aw_q.size() > 0 && int'($urandom % 100) < knobs.w_pct;
    end
  end

  // Completion queries as the writer makes them, one job at a time
  int queries_done = 0;
  int drain_waits = 0;
  int query_job = -1;
  int query_wait = 0;

  task automatic check_area(int j);
    int   missing;
    int   twice;
    int   wrong;
    int   stray;
    job_t job;
    job = jobs[j];
    missing = 0;
    twice = 0;
    wrong = 0;
    stray = 0;
    for (int s = 0; s < job.span_count; s++) begin
      span_t span;
      int kind;
      span = spans[job.span_first+s];
      kind = (span.kind == 0 && job_write_err[j]) ? 1 : span.kind;
      for (int i = span.first; i < span.last; i++) begin
        longint unsigned addr;
        logic [7:0] want;
        int count;
        addr  = job.out_addr + i;
        want  = area_words[job.area_first+i/32][8*(i%32)+:8];
        count = written.exists(addr) ? written[addr] : 0;
        if (kind == 2 && count != 0) stray++;
        if (kind == 0 && count == 0) missing++;
        if (count > 1) twice++;
        if (count >= 1 && kind != 2 && written_value[addr] != want) begin
          wrong++;
          if (wrong <= 4) fail($sformatf("job %0d UCI byte %0d: %h, %h expected", j, i, written_value[addr], want));
        end
      end
    end
    if (missing || twice || wrong || stray)
      fail($sformatf(
           "job %0d UCI area of %0d bytes: %0d missing, %0d written twice, %0d wrong, %0d written that belong to blocks never loaded",
           j,
           job.area_bytes,
           missing,
           twice,
           wrong,
           stray
           ));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tag.query_tag   <= '0;
      tag.query_c     <= '0;
      tag.clear_valid <= 1'b0;
      tag.clear_tag   <= '0;
      query_job = -1;
    end else begin
      tag.clear_valid <= 1'b0;
      if (query_job < 0) begin
        if (query_q.size() > 0) begin
          query_job = query_q.pop_front();
          tag.query_tag <= TAG_W'(jobs[query_job].tag);
          tag.query_c   <= C_W'(jobs[query_job].c);
          query_wait = 0;
        end
      end else begin
        query_wait++;
        if (query_wait == 2 && !tag.drained) drain_waits++;
        if (query_wait >= 2 && tag.drained) begin
          bit want;
          int j;
          j = query_job;
          want = jobs[j].complete && !job_write_err[j];
          if (tag.complete != want)
            fail($sformatf(
                 "job %0d (tag %0d): UCI complete %0b, %0b expected%s",
                 j,
                 jobs[j].tag,
                 tag.complete,
                 want,
                 job_write_err[j] ? " after a write error" : ""
                 ));
          foreach (aw_q[i]) if (area_of(aw_q[i].addr) == j) fail($sformatf("job %0d drained with its burst at %h still open", j, aw_q[i].addr));
          foreach (b_q[i]) if (area_of(b_q[i].addr) == j) fail($sformatf("job %0d drained before the response of its burst at %h", j, b_q[i].addr));
          job_queried[j] = 1'b1;
          check_area(j);
          tag.clear_valid <= 1'b1;
          tag.clear_tag   <= TAG_W'(jobs[j].tag);
          queries_done++;
          query_job = -1;
        end else if (query_wait > DRAIN_CYCLES) begin
          fail($sformatf("job %0d (tag %0d) not drained after %0d cycles", query_job, jobs[query_job].tag, DRAIN_CYCLES));
          job_queried[query_job] = 1'b1;
          queries_done++;
          query_job = -1;
        end
      end
    end
  end

  // Reading the cases
  int fd;

  function automatic bit read_section();
    string label;
    int v[12];
    longint unsigned a0;
    longint unsigned a1;
    logic [LANES_W-1:0] lanes;
    logic [255:0] wide;
    jobs.delete();
    blocks.delete();
    grid_words.delete();
    area_words.delete();
    spans.delete();
    fetch_beats_list.delete();
    error_beats.delete();
    llr_words.delete();
    plain_beats.delete();
    if ($fscanf(fd, "%s", label) != 1) return 1'b0;
    if (label != "section") begin
      $display("FAIL: %s where a section starts", label);
      return 1'b0;
    end
    void'($fscanf(fd, "%s %d", section_name, v[0]));
    section_alone = v[0] != 0;
    void'($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11]));
    knobs.lat_min = v[0];
    knobs.lat_max = v[1];
    knobs.fetch_pct = v[2];
    knobs.in_gap_pct = v[3];
    knobs.out_pct = v[4];
    knobs.aw_pct = v[5];
    knobs.w_pct = v[6];
    knobs.b_lat = v[7];
    knobs.wr_err_permille = v[8];
    knobs.slots = v[9];
    knobs.rate = v[10] != 0;
    knobs.wr_err_want = v[11] != 0;
    forever begin
      void'($fscanf(fd, "%s", label));
      if (label == "end") return 1'b1;
      if (label == "job") begin
        job_t job;
        void'($fscanf(fd, "%d %d %d %d %d %d %d %h %h %h %d %h %h", v[0], v[1], v[2], v[3], v[4], v[5], v[6], a0, a1, v[7], v[8], v[9], v[10]));
        job.tag = v[1];
        job.ue = v[2];
        job.uci = v[3] != 0;
        job.layers = v[4];
        job.qm = v[5];
        job.c = v[6];
        job.llr_addr = a0;
        job.out_addr = a1;
        job.area_bytes = v[7];
        job.complete = v[8] != 0;
        job.grid_beats = v[9];
        job.span_count = v[10];
        job.grid_first = grid_words.size();
        job.area_first = area_words.size();
        job.span_first = spans.size();
        job.words = '0;
        if (job.uci) begin
          void'($fscanf(fd, "%s", label));
          for (int w = 0; w < 16; w++) void'($fscanf(fd, "%h", job.words[w]));
          for (int i = 0; i < job.grid_beats; i++) begin
            void'($fscanf(fd, "%s %h", label, lanes));
            grid_words.push_back(lanes);
          end
          for (int i = 0; i < (job.area_bytes + 31) / 32; i++) begin
            void'($fscanf(fd, "%s %h", label, wide));
            area_words.push_back(wide);
          end
          for (int i = 0; i < job.span_count; i++) begin
            span_t span;
            void'($fscanf(fd, "%s %h %h %d", label, span.first, span.last, span.kind));
            spans.push_back(span);
          end
        end
        jobs.push_back(job);
      end else if (label == "blk") begin
        block_t item;
        void'($fscanf(fd, "%d %d %h %d %d %h %d %h %h %h %h %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11]));
        item.job = v[0];
        item.cb = v[1];
        item.e = v[2];
        item.reload = v[3] != 0;
        item.err = v[4] != 0;
        item.abort_after = v[5];
        item.drop = v[6] != 0;
        item.withdrawn = v[11] != 0;
        item.start = v[7];
        item.words = v[8];
        item.fetch_count = v[9];
        item.err_count = v[10];
        item.llr_first = llr_words.size();
        if (jobs[item.job].uci) begin
          item.fetch_first = fetch_beats_list.size();
          item.err_first   = error_beats.size();
          void'($fscanf(fd, "%s", label));
          for (int i = 0; i < item.fetch_count; i++) begin
            void'($fscanf(fd, "%h", v[11]));
            fetch_beats_list.push_back(v[11]);
          end
          void'($fscanf(fd, "%s", label));
          for (int i = 0; i < item.err_count; i++) begin
            void'($fscanf(fd, "%h", v[11]));
            error_beats.push_back(v[11]);
          end
          for (int i = 0; i < item.words; i++) begin
            void'($fscanf(fd, "%s %h", label, lanes));
            llr_words.push_back(lanes);
          end
        end else begin
          item.fetch_first = plain_beats.size();
          item.err_first   = 0;
          item.fetch_count = item.words;
          for (int i = 0; i < item.words; i++) begin
            plain_t p;
            void'($fscanf(fd, "%s %h %h %d %d %d", label, p.llr, p.count, p.first, p.last, p.err));
            plain_beats.push_back(p);
          end
        end
        blocks.push_back(item);
      end else begin
        $display("FAIL: unknown line %s", label);
        return 1'b0;
      end
    end
  endfunction

  task automatic start_section();
    int n;
    n = blocks.size();
    blk_buffer = new[n];
    blk_commands = new[n];
    blk_fetched = new[n];
    blk_dispatched = new[n];
    blk_taken = new[n];
    blk_aborted = new[n];
    blk_cursor = new[n];
    blk_sent = new[n];
    blk_done = new[n];
    blk_out_word = new[n];
    job_write_err = new[jobs.size()];
    job_queried = new[jobs.size()];
    job_blocks_left = new[jobs.size()];
    saved_cursor.delete();
    foreach (blocks[i]) job_blocks_left[blocks[i].job]++;
    foreach (record_live[t]) record_live[t] = 1'b0;
    foreach (jobs[j]) begin
      if (jobs[j].uci) begin
        records[jobs[j].tag] = ly_uci_pkg::record_from_words(jobs[j].words);
        record_live[jobs[j].tag] = 1'b1;
      end
    end
    dispatch_next = 0;
    out_block = 0;
    out_beats = 0;
    out_first_cycle = -1;
    stall_cycles = 0;
    bursts = 0;
    write_errors = 0;
    error_events = 0;
    queries_done = 0;
    drain_waits = 0;
    back_to_back = 0;
    withdrawn_tails = 0;
    withdrawn_held = 0;
    written.delete();
    written_value.delete();
    running = 1'b1;
  endtask

  task automatic check_section(int section);
    int uci_jobs;
    int withdrawn_blocks;
    uci_jobs = 0;
    withdrawn_blocks = 0;
    foreach (jobs[j]) if (jobs[j].uci) uci_jobs++;
    foreach (blocks[i]) if (blocks[i].withdrawn) withdrawn_blocks++;
    if (withdrawn_tails != withdrawn_blocks) fail($sformatf("%0d tails of withdrawn blocks taken, %0d expected", withdrawn_tails, withdrawn_blocks));
    // A third staging buffer lets another UE's block in while one is extracted and the next one's tail waits
    if (withdrawn_blocks > 1 && STAGE_BUFFERS > 2 && withdrawn_held == 0) fail("no tail of a withdrawn block came while ly_uci held another block");
    if (withdrawn_blocks > 0)
      $display("%0d tails of withdrawn blocks, %0d of them while ly_uci held another block", withdrawn_tails, withdrawn_held);
    if (error_events > write_errors) fail($sformatf("%0d write error events for %0d error responses", error_events, write_errors));
    if (write_errors > 0 && error_events == 0) fail($sformatf("no write error event for %0d error responses", write_errors));
    if (knobs.wr_err_want && write_errors == 0) fail("no write error was injected");
    if (knobs.rate && stall_cycles > 2 * blocks.size())
      fail($sformatf("pass-through stalled the loader for %0d cycles over %0d blocks", stall_cycles, blocks.size()));
    if (knobs.rate) $display("figure uci_pass_stall_cycles %0d", stall_cycles);
    $display(
        "section %0d %s: %0d jobs (%0d with UCI), %0d blocks, %0d LLR beats in %0d cycles, %0d UCI bursts, %0d error responses, %0d queries waited for the drain, %0d blocks right behind another on the input",
        section, section_name, jobs.size(), uci_jobs, blocks.size(), out_beats, out_last_cycle - out_first_cycle + 1, bursts, write_errors,
        drain_waits, back_to_back);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d in section %s: %0d of %0d blocks dispatched, %0d out, %0d queries done, %0d returns waiting", cycle,
               section_name, dispatch_next, blocks.size(), out_block, queries_done, returns.size());
      $fatal(1, "watchdog");
    end
    if (failures >= ERRORS_MAX) $fatal(1, "FAIL: too many errors");
  end

  initial begin
    string cases;
    string case_name;
    bit one_case;
    int section;
    bit more;
    int uci_jobs;
    knobs.out_pct = 100;
    knobs.lat_max = 1;
    knobs.slots   = 16;
    foreach (abort_level[b]) abort_level[b] = 1'b0;
    foreach (buffer_busy[b]) buffer_busy[b] = 1'b0;
    foreach (buffer_release[b]) buffer_release[b] = 0;
    foreach (ue_busy[u]) ue_busy[u] = 0;
    trace = $test$plusargs("trace");
    one_case = $value$plusargs("case=%s", case_name);
    if (!$value$plusargs("cases=%s", cases)) begin
      $display("FAIL: no +cases");
      $finish;
    end
    fd = $fopen({cases, "/uci_top_cases.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open the cases in %s", cases);
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    section = 0;
    more = read_section();
    while (more) begin
      if (one_case ? section_name != case_name : section_alone) begin
        more = read_section();
        continue;
      end
      start_section();
      uci_jobs = 0;
      foreach (jobs[j]) if (jobs[j].uci) uci_jobs++;
      while (out_block < blocks.size() || queries_done < uci_jobs || aw_q.size() != 0 || b_q.size() != 0) @(posedge clk);
      repeat (ABORT_HOLD_CYCLES + 10) @(posedge clk);
      running = 1'b0;
      check_section(section);
      section++;
      more = read_section();
    end
    if (section == 0) fail("no section ran");
    if (failures == 0) $display("PASS: %0d sections", section);
    else $display("FAIL: %0d errors", failures);
    $finish;
  end

endmodule
