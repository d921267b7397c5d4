// LLR fetch for phase 1, scaled and saturated to 6 bits. We read each code
// block's E bytes in bursts that stay inside 4 KB pages, with return-buffer
// space reserved for every beat before its AR goes out, so the read data is
// always taken at once. Up to one code block per staging buffer is held here,
// and the next one is taken as soon as the reads of the one ahead are issued,
// so the blocks' data returns back to back. The output side strips the
// unaligned head, shifts each LLR by the UE's scale and sends 32 LLRs a beat.
// A block of a job with UCI is read by the walker's fetch commands instead,
// and every memory beat it gets back goes out whole, scaled, with its own
// error flag.
module ly_llrin
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;
(
    input logic clk,
    input logic rst_n,
    ly_cb_if.dst dispatch,
    ly_rd_if.req rd,
    ly_llr_if.src llr,
    ly_ctl_if.load ctl,
    ly_walk_if.load walk,
    ly_cursor_if.dst reload_cursor
);

  localparam int unsigned RBUF_DEPTH = QUOTA_RD_LLR * BURST_MAX;
  localparam int unsigned CREDIT_W = $clog2(RBUF_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(QUOTA_RD_LLR + 1);
  localparam int unsigned BEATS_W = ly_uci_pkg::BEAT_W;
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_W = $clog2(BURST_MAX + 1);
  localparam int unsigned ENTRIES = STAGE_BUFFERS;
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned BUFFER_SLOTS = 1 << BUF_W;
  localparam int unsigned RBUF_W = DATA_W + 1;
  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);
  localparam int unsigned FETCH_W = ly_uci_pkg::BEAT_W;
  localparam int unsigned HIGH_W = ADDR_W - OFFSET_W - FETCH_W;

  // Code blocks between dispatch and their last beat
  logic [ENTRIES-1:0] entry_valid;
  cb_t entry_cb[ENTRIES];
  logic [BUF_W-1:0] entry_buffer[ENTRIES];
  logic [BEATS_W-1:0] entry_issued[ENTRIES];
  logic [ENTRIES-1:0] entry_req_done;
  logic [ENTRIES-1:0] entry_aborted;
  logic [ENTRIES-1:0] entry_walked;
  logic [ENTRY_W-1:0] alloc_index;
  logic [ENTRY_W-1:0] req_index;
  logic [ENTRY_W-1:0] out_index;

  // Entry fields at the three pointers
  logic alloc_busy;
  logic [BUF_W-1:0] req_buffer;
  cb_t req_cb;
  logic req_aborted;
  logic [BEATS_W-1:0] req_issued;
  logic head_valid;
  cb_t head_cb;
  logic [BUF_W-1:0] head_buffer;
  logic [BEATS_W-1:0] head_issued;
  logic head_req_done;
  logic head_walked;
  logic [BUFFER_SLOTS-1:0] stage_abort;

  // Request side
  logic req_busy;
  logic [ADDR_W-1:0] req_addr;
  logic [BEATS_W-1:0] req_left;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [CREDIT_W-1:0] credit;
  logic ar_pending;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [LEN_W-1:0] ar_len_q;
  logic [BURST_W-1:0] burst_beats;
  logic [PAGE_W:0] page_left;
  logic req_abort;
  logic issue;
  logic [OFFSET_W+E_W:0] span;
  logic [BEATS_W-1:0] beats_total;
  logic accept;
  logic issue_ready;
  logic [BURST_W-1:0] issue_beats;
  logic issue_last;
  logic [ADDR_W-1:0] fetch_addr;
  logic [FETCH_W:0] fetch_low;
  logic [HIGH_W-1:0] req_high_next;

  // Walk request and fetch commands of a UCI block
  logic req_uci;
  logic walk_pending;
  logic walk_taken;
  uci_cursor_t walk_cursor;

  // Output side
  logic head_started;
  logic [BEATS_W-1:0] head_received;
  logic [E_W-1:0] out_left;
  logic first_sent;
  logic err_seen;
  logic have_prev;
  logic [DATA_W-1:0] prev_data;
  logic prev_err;
  logic prev_last;
  logic rbuf_valid;
  logic rbuf_pop;
  logic [RBUF_W-1:0] rbuf_head;
  logic [DATA_W-1:0] in_data;
  logic in_err;
  logic head_aborted;
  logic [OFFSET_W-1:0] offset;
  logic [SCALE_W-1:0] head_scale;
  logic need_next;
  logic out_free;
  logic emit;
  logic emit_block;
  logic emit_beat;
  logic emit_tail;
  logic head_uci;
  logic beat_last;
  logic drain_done;
  logic [COUNT_W-1:0] emit_count;
  logic emit_last;
  logic [LLRS_PER_CYCLE-1:0][LLR_IN_W-1:0] aligned;
  logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] scaled;
  logic out_valid;

  function automatic logic [ENTRY_W-1:0] next_entry(input logic [ENTRY_W-1:0] index);
    return (index == ENTRY_W'(ENTRIES - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [CH_W-1:0] scale_llr(input logic [LLR_IN_W-1:0] x, input logic [SCALE_W-1:0] shift);
    logic signed [LLR_IN_W:0] value;
    logic signed [LLR_IN_W:0] rounded;
    value = signed'({x[LLR_IN_W-1], x});
    if (shift == '0) rounded = value;
    else rounded = (value + (LLR_IN_W + 1)'(1 << (shift - 1'b1))) >>> shift;
    if (rounded > (LLR_IN_W + 1)'(CH_MAX)) rounded = (LLR_IN_W + 1)'(CH_MAX);
    else if (rounded < -(LLR_IN_W + 1)'(CH_MAX)) rounded = -(LLR_IN_W + 1)'(CH_MAX);
    return rounded[CH_W-1:0];
  endfunction

  // Entry lookup. In the large build the pointers and buffer numbers take four
  // values in two bits for three entries, so we read the tables by compare and
  // never by index. A buffer number past the last staging buffer reads as not
  // aborted.
  always_comb begin
    stage_abort = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) stage_abort[b] = ctl.abort_stage[b];
  end

  always_comb begin
    alloc_busy = 1'b0;
    req_buffer = '0;
    req_cb = '0;
    req_aborted = 1'b0;
    req_issued = '0;
    head_valid = 1'b0;
    head_cb = '0;
    head_buffer = '0;
    head_issued = '0;
    head_req_done = 1'b0;
    head_walked = 1'b0;
    head_aborted = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (alloc_index == ENTRY_W'(i)) alloc_busy = entry_valid[i];
      if (req_index == ENTRY_W'(i)) begin
        req_buffer = entry_buffer[i];
        req_cb = entry_cb[i];
        req_aborted = entry_aborted[i];
        req_issued = entry_issued[i];
      end
      if (out_index == ENTRY_W'(i)) begin
        head_valid = entry_valid[i];
        head_cb = entry_cb[i];
        head_buffer = entry_buffer[i];
        head_issued = entry_issued[i];
        head_req_done = entry_req_done[i];
        head_walked = entry_walked[i];
        head_aborted = entry_aborted[i];
      end
    end
  end

  // Dispatch
  assign accept = dispatch.valid && dispatch.ready;
  assign dispatch.ready = rst_n && !req_busy && !alloc_busy;
  assign span = (OFFSET_W + E_W + 1)'(dispatch.cb.llr_addr[OFFSET_W-1:0]) + (OFFSET_W + E_W + 1)'(dispatch.cb.e) - 1'b1;
  assign beats_total = BEATS_W'(span >> OFFSET_W) + 1'b1;

  // Burst size: quota of 16 beats, the code block's rest, the 4 KB page
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(req_addr[OFFSET_W+:PAGE_W]);
  always_comb begin
    burst_beats = BURST_W'(BURST_MAX);
    if (req_left < BEATS_W'(burst_beats)) burst_beats = BURST_W'(req_left);
    if ((PAGE_W + 1)'(burst_beats) > page_left) burst_beats = BURST_W'(page_left);
  end

  // A UCI block takes its bursts from the fetch commands, once the walker has
  // its request. Its start address stays the grid's first beat.
  assign req_abort = req_busy && (stage_abort[req_buffer] || req_aborted);
  assign issue_ready = req_busy && !req_abort && !ar_pending && (outstanding < OUTSTANDING_W'(QUOTA_RD_LLR));
  assign issue_beats = req_uci ? walk.fetch_beats : burst_beats;
  assign issue_last = req_uci ? walk.fetch_last : (req_left == BEATS_W'(burst_beats));
  // Command address as a short add and a carry select, with the upper part's
  // increment made at dispatch, because fetch_beat arrives late in the cycle
  assign fetch_low = {1'b0, req_addr[OFFSET_W+:FETCH_W]} + {1'b0, walk.fetch_beat};
  assign fetch_addr = {fetch_low[FETCH_W] ? req_high_next : req_addr[ADDR_W-1-:HIGH_W], fetch_low[FETCH_W-1:0], OFFSET_W'(0)};
  assign walk.fetch_ready = rst_n && issue_ready && req_uci && walk_taken && (credit >= CREDIT_W'(walk.fetch_beats));
  assign issue = req_uci ? (walk.fetch_valid && walk.fetch_ready) : (issue_ready && (credit >= CREDIT_W'(burst_beats)));

  // Walk request in dispatch order. There is at most one, because the request
  // side stays on a UCI block until its last command. We withdraw it when a
  // deadline stop ends the block first, so the walker never starts a block
  // whose reads are over. Such a block's tail beat then leaves with cb.uci
  // clear, because ly_uci holds nothing of it and takes a UCI tail as the
  // stop of the block it holds.
  assign walk.req_valid = rst_n && walk_pending && !req_abort;
  assign walk.req_cb = req_cb;
  assign walk.req_buffer = req_buffer;
  assign walk.req_cursor = walk_cursor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_uci <= 1'b0;
      walk_pending <= 1'b0;
      walk_taken <= 1'b0;
      walk_cursor <= '0;
      req_high_next <= '0;
    end else begin
      if (accept) begin
        req_uci <= dispatch.cb.uci;
        req_high_next <= dispatch.cb.llr_addr[ADDR_W-1-:HIGH_W] + 1'b1;
        walk_pending <= dispatch.cb.uci;
        walk_taken <= 1'b0;
        walk_cursor <= reload_cursor.valid ? reload_cursor.cursor : '0;
      end else if (walk.req_valid && walk.req_ready) begin
        walk_pending <= 1'b0;
        walk_taken <= 1'b1;
      end else if (req_abort) begin
        walk_pending <= 1'b0;
      end
    end
  end

  assign rd.ar_valid = rst_n && ar_pending;
  assign rd.ar_addr = ar_addr_q;
  assign rd.ar_len = ar_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_busy <= 1'b0;
      req_addr <= '0;
      req_left <= '0;
      req_index <= '0;
      alloc_index <= '0;
      ar_pending <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else begin
      if (rd.ar_valid && rd.ar_ready) ar_pending <= 1'b0;

      if (accept) begin
        req_busy <= 1'b1;
        req_addr <= {dispatch.cb.llr_addr[ADDR_W-1:OFFSET_W], OFFSET_W'(0)};
        req_left <= beats_total;
        req_index <= alloc_index;
        alloc_index <= next_entry(alloc_index);
      end else if (req_abort) begin
        req_busy <= 1'b0;
      end else if (issue) begin
        ar_pending <= 1'b1;
        ar_addr_q  <= req_uci ? fetch_addr : req_addr;
        ar_len_q   <= LEN_W'(issue_beats - 1'b1);
        if (!req_uci) begin
          req_addr <= req_addr + (ADDR_W'(burst_beats) << OFFSET_W);
          req_left <= req_left - BEATS_W'(burst_beats);
        end
        if (issue_last) req_busy <= 1'b0;
      end
    end
  end

  // Bursts in flight and reserved return-buffer beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      credit <= CREDIT_W'(RBUF_DEPTH);
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(rd.r_valid && rd.r_last);
      credit <= credit - (issue ? CREDIT_W'(issue_beats) : '0) + CREDIT_W'(rbuf_pop);
    end
  end

  // Read data, taken every cycle
  ly_llrin_rbuf #(
      .WIDTH(RBUF_W),
      .DEPTH(RBUF_DEPTH)
  ) u_rbuf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd.r_valid),
      .in_data({rd.r_err, rd.r_data}),
      .out_valid(rbuf_valid),
      .out_ready(rbuf_pop),
      .out_data(rbuf_head)
  );

  // Errored beats carry no LLRs
  assign in_err  = rbuf_head[DATA_W];
  assign in_data = in_err ? '0 : rbuf_head[DATA_W-1:0];

  // Entry table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_req_done <= '0;
      entry_aborted <= '0;
      entry_walked <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        entry_cb[i] <= '0;
        entry_buffer[i] <= '0;
        entry_issued[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (entry_valid[i] && stage_abort[entry_buffer[i]]) entry_aborted[i] <= 1'b1;
      end

      if (issue) entry_issued[req_index] <= req_issued + BEATS_W'(issue_beats);
      if (req_abort || (issue && issue_last)) entry_req_done[req_index] <= 1'b1;
      if (walk.req_valid && walk.req_ready) entry_walked[req_index] <= 1'b1;

      if (emit_last) entry_valid[out_index] <= 1'b0;

      if (accept) begin
        entry_valid[alloc_index] <= 1'b1;
        entry_cb[alloc_index] <= dispatch.cb;
        entry_buffer[alloc_index] <= dispatch.buffer;
        entry_issued[alloc_index] <= '0;
        entry_req_done[alloc_index] <= 1'b0;
        entry_aborted[alloc_index] <= stage_abort[dispatch.buffer];
        entry_walked[alloc_index] <= 1'b0;
      end
    end
  end

  // Output side: aligned beats of the head entry, or for a UCI block its
  // memory beats as they return. A UCI beat waits in prev_data, where the
  // funnel at offset 0 passes it whole, so the LLR path gets no extra mux. It
  // is the block's last when, as it is taken, the command with fetch_last has
  // been issued and no other beat is due.
  assign head_uci = head_cb.uci;
  assign need_next = (offset != '0) && (out_left > E_W'(BEAT_BYTES - offset));
  assign out_free = !out_valid || llr.ready;
  assign drain_done = head_req_done && (head_received == head_issued);
  assign beat_last = head_req_done && (head_received + 1'b1 == head_issued);
  assign emit_block = head_started && !head_aborted && !head_uci && have_prev && (!need_next || rbuf_valid) && out_free;
  assign emit_beat = head_started && !head_aborted && head_uci && have_prev && out_free;
  assign emit = emit_block || emit_beat;
  assign emit_tail = head_started && head_aborted && drain_done && out_free;
  assign emit_count = (head_uci || out_left > E_W'(LLRS_PER_CYCLE)) ? COUNT_W'(LLRS_PER_CYCLE) : COUNT_W'(out_left);
  assign emit_last = emit_tail || (emit_block && out_left <= E_W'(LLRS_PER_CYCLE)) || (emit_beat && prev_last);

  always_comb begin
    rbuf_pop = 1'b0;
    if (head_started && rbuf_valid) begin
      if (head_aborted) rbuf_pop = (head_received != head_issued);
      else if (head_uci) rbuf_pop = !have_prev || (emit_beat && !prev_last);
      else if (emit_block) rbuf_pop = need_next || (out_left > E_W'(LLRS_PER_CYCLE));
      else rbuf_pop = !have_prev;
    end
  end

  // Funnel shift across the previous and the incoming beat
  assign aligned = DATA_W'({in_data, prev_data} >> {offset, 3'b000});

  always_comb begin
    for (int j = 0; j < LLRS_PER_CYCLE; j++) scaled[j] = scale_llr(aligned[j], head_scale);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_index <= '0;
      head_started <= 1'b0;
      head_received <= '0;
      out_left <= '0;
      offset <= '0;
      head_scale <= '0;
      first_sent <= 1'b0;
      err_seen <= 1'b0;
      have_prev <= 1'b0;
      prev_data <= '0;
      prev_err <= 1'b0;
      prev_last <= 1'b0;
    end else begin
      if (!head_started) begin
        if (head_valid) begin
          head_started <= 1'b1;
          head_received <= '0;
          out_left <= head_cb.e;
          offset <= head_cb.uci ? '0 : head_cb.llr_addr[OFFSET_W-1:0];
          head_scale <= head_cb.scale;
          first_sent <= 1'b0;
          err_seen <= 1'b0;
          have_prev <= 1'b0;
        end
      end else begin
        if (rbuf_pop) begin
          head_received <= head_received + 1'b1;
          err_seen <= err_seen || in_err;
        end

        if (emit) first_sent <= 1'b1;

        if (head_aborted) begin
          have_prev <= 1'b0;
        end else if (head_uci) begin
          if (rbuf_pop) begin
            have_prev <= 1'b1;
            prev_data <= in_data;
            prev_err  <= in_err;
            prev_last <= beat_last;
          end else if (emit_beat) begin
            have_prev <= 1'b0;
          end
        end else if (emit_block) begin
          out_left  <= out_left - E_W'(emit_count);
          have_prev <= rbuf_pop;
          if (rbuf_pop) prev_data <= in_data;
        end else if (rbuf_pop) begin
          have_prev <= 1'b1;
          prev_data <= in_data;
        end

        if (emit_last) begin
          head_started <= 1'b0;
          out_index <= next_entry(out_index);
        end
      end
    end
  end

  // Output register, quiet while in reset
  assign llr.valid = rst_n && out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      llr.first <= 1'b0;
      llr.last <= 1'b0;
      llr.cb <= '0;
      llr.buffer <= '0;
      llr.llr <= '0;
      llr.count <= '0;
      llr.err <= 1'b0;
    end else begin
      if (out_valid && llr.ready) out_valid <= 1'b0;
      if (emit || emit_tail) begin
        out_valid <= 1'b1;
        llr.first <= !first_sent;
        llr.last <= emit_last;
        llr.cb <= head_cb;
        llr.cb.uci <= head_uci && head_walked;
        llr.buffer <= head_buffer;
        llr.llr <= emit_tail ? '0 : scaled;
        llr.count <= emit_tail ? '0 : emit_count;
        llr.err <= emit_tail || (head_uci ? prev_err : (emit_last && (err_seen || (rbuf_pop && in_err))));
      end
    end
  end

endmodule
