// LLR fetch unit test with UCI blocks: a testbench walker, UCI jobs mixed with plain blocks, and a memory with read errors
module tb_llrin_uci;
  import ly_pkg::*;
  import ly_uci_pkg::uci_cursor_t;

  localparam int unsigned MAX_BLOCKS = 512;
  localparam int unsigned MAX_COMMANDS = 16384;
  localparam int unsigned MAX_BEATS = 65536;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STALL_CYCLES = 20_000;
  localparam int unsigned LATENCY_MAX = 200;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  // Blocks of the rate part at the end, and the least share of the plain
  // blocks' beats a cycle that the UCI blocks must reach there. It is the
  // load-rate target of UCI jobs, which the fetch alone has to meet as well.
  localparam int unsigned RATE_BLOCKS = 12;
  localparam int unsigned RATE_BEATS = 300;
  localparam real RATE_SHARE = 0.85;

  // Deadline stop triggers
  localparam int ABORT_NONE = 0;
  localparam int ABORT_DELAY = 1;
  localparam int ABORT_BEATS = 2;

  logic   clk;
  logic   rst_n;
  longint cycle;

  ly_cb_if dispatch ();
  ly_rd_if rd ();
  ly_llr_if llr ();
  ly_ctl_if ctl ();
  ly_walk_if walk ();
  ly_cursor_if reload_cursor ();

  ly_llrin u_llrin (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .rd(rd),
      .llr(llr),
      .ctl(ctl),
      .walk(walk),
      .reload_cursor(reload_cursor)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Blocks
  int block_count;
  bit block_uci[MAX_BLOCKS];
  bit block_reload[MAX_BLOCKS];
  int block_shift[MAX_BLOCKS];
  logic [ADDR_W-1:0] block_addr[MAX_BLOCKS];
  int block_e[MAX_BLOCKS];
  int block_command_base[MAX_BLOCKS];
  int block_commands[MAX_BLOCKS];
  int block_beat_base[MAX_BLOCKS];
  int block_beats[MAX_BLOCKS];
  int block_abort_on[MAX_BLOCKS];
  int block_abort_at[MAX_BLOCKS];
  bit block_rate[MAX_BLOCKS];
  uci_cursor_t block_cursor[MAX_BLOCKS];

  // Fetch commands and the grid beats they read, in block order
  int command_count;
  int command_beat[MAX_COMMANDS];
  int command_length[MAX_COMMANDS];
  int beat_count;
  int beat_index[MAX_BEATS];

  // Memory: line contents from a hash, and lines that answer with an error
  logic [31:0] salt;
  bit error_line[logic [ADDR_W-6:0]];
  logic [ADDR_W-1:0] next_addr;

  task automatic fail(input string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $error("FAIL");
    $finish;
  endtask

  function automatic logic [7:0] memory_byte(input logic [ADDR_W-6:0] line, input int position);
    logic [31:0] h;
    h = line[31:0] * 32'h9E37_79B1 ^ {24'(line[ADDR_W-6:32]), 8'(position)} ^ salt;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    return h[23:16];
  endfunction

  function automatic logic [DATA_W-1:0] memory_line(input logic [ADDR_W-6:0] line);
    logic [DATA_W-1:0] data;
    for (int j = 0; j < BEAT_BYTES; j++) data[8*j+:8] = memory_byte(line, j);
    return data;
  endfunction

  function automatic logic [CH_W-1:0] expected_llr(input logic [7:0] raw, input int shift);
    int value;
    value = int'($signed(raw));
    if (shift != 0) value = (value + (1 << (shift - 1))) >>> shift;
    if (value > CH_MAX) value = CH_MAX;
    if (value < -CH_MAX) value = -CH_MAX;
    return CH_W'(value);
  endfunction

  function automatic logic [ADDR_W-6:0] grid_line(input int id, input int beat);
    return block_addr[id][ADDR_W-1:5] + (ADDR_W - 5)'(beat);
  endfunction

  function automatic int page_room(input int id, input int beat);
    logic [ADDR_W-6:0] line;
    line = grid_line(id, beat);
    return PAGE_BEATS - int'(line[6:0]);
  endfunction

  function automatic uci_cursor_t random_cursor();
    logic [511:0] bits;
    for (int i = 0; i < 16; i++) bits[32*i+:32] = $urandom();
    return uci_cursor_t'(bits[$bits(uci_cursor_t)-1:0]);
  endfunction

  // Grid or block start: fresh memory, often a few beats short of a 4 KB edge
  function automatic logic [ADDR_W-1:0] fresh_addr(input int bytes);
    logic [ADDR_W-1:0] start;
    next_addr = next_addr + ADDR_W'($urandom_range(64, 2048));
    if ($urandom_range(0, 2) == 0) next_addr = {next_addr[ADDR_W-1:12] + 1'b1, 12'h000} - ADDR_W'($urandom_range(1, 600));
    start = next_addr;
    next_addr = next_addr + ADDR_W'(bytes + 64);
    return start;
  endfunction

  // A run of grid beats cut into commands of up to 16 beats inside one page,
  // the longest one allowed or a shorter one at random
  task automatic add_run(input int id, input int first, input int last, input bit longest);
    int beat;
    beat = first;
    while (beat <= last) begin
      int most;
      int length;
      most = last - beat + 1;
      if (most > BURST_MAX) most = BURST_MAX;
      if (most > page_room(id, beat)) most = page_room(id, beat);
      length = (longest || $urandom_range(0, 1) == 0) ? most : $urandom_range(1, most);
      if (command_count == MAX_COMMANDS) fail("too many commands");
      command_beat[command_count] = beat;
      command_length[command_count] = length;
      command_count++;
      block_commands[id]++;
      for (int i = 0; i < length; i++) begin
        if (beat_count == MAX_BEATS) fail("too many beats");
        beat_index[beat_count] = beat + i;
        beat_count++;
        block_beats[id]++;
      end
      beat = beat + length;
    end
  endtask

  task automatic new_block(input bit uci, input logic [ADDR_W-1:0] addr, input int e, output int id);
    if (block_count == MAX_BLOCKS) fail("too many blocks");
    id = block_count;
    block_count++;
    block_uci[id] = uci;
    block_reload[id] = 1'b0;
    block_shift[id] = $urandom_range(0, 7);
    block_addr[id] = addr;
    block_e[id] = e;
    block_command_base[id] = command_count;
    block_commands[id] = 0;
    block_beat_base[id] = beat_count;
    block_beats[id] = 0;
    block_abort_on[id] = ABORT_NONE;
    block_abort_at[id] = 0;
    block_rate[id] = 1'b0;
    block_cursor[id] = random_cursor();
  endtask

  // Lines of a block's reads that answer with an error, now and then
  task automatic add_errors(input int id);
    int beats;
    if ($urandom_range(0, 4) != 0) return;
    beats = block_uci[id] ? block_beats[id] : int'((block_addr[id] + ADDR_W'(block_e[id] - 1)) >> 5) - int'(block_addr[id] >> 5) + 1;
    repeat ($urandom_range(
        1, 3
    )) begin
      int beat;
      beat = $urandom_range(0, beats - 1);
      if (block_uci[id]) error_line[grid_line(id, beat_index[block_beat_base[id]+beat])] = 1'b1;
      else error_line[grid_line(id, beat)] = 1'b1;
    end
  endtask

  // Deadline stops now and then: a delay after dispatch, short enough at
  // times to come before the walker takes the request, or a count of the
  // block's own beats streamed
  task automatic add_abort(input int id, input int expected_beats);
    case ($urandom_range(
        0, 15
    ))
      0: begin
        block_abort_on[id] = ABORT_DELAY;
        block_abort_at[id] = $urandom_range(0, 12);
      end
      1: begin
        block_abort_on[id] = ABORT_DELAY;
        block_abort_at[id] = $urandom_range(13, 400);
      end
      2, 3: begin
        block_abort_on[id] = ABORT_BEATS;
        block_abort_at[id] = $urandom_range(1, expected_beats);
      end
      default: ;
    endcase
  endtask

  // One UCI job: a grid split into the ranges of its blocks. A range ends in
  // the beat where the next one starts, or in the beat before it. Some blocks
  // are then loaded again as reloads over a part of their range, with gaps.
  task automatic add_uci_job(input int grid_beats, input int blocks, input int reloads, input bit longest);
    logic [ADDR_W-1:0] grid;
    int first[$];
    int last[$];
    int start;
    int ids[$];
    grid = fresh_addr(grid_beats * BEAT_BYTES);
    start = 0;
    for (int b = 0; b < blocks; b++) begin
      int stop;
      if (b == blocks - 1) stop = grid_beats - 1;
      else stop = start + $urandom_range(0, (grid_beats - 1 - start) / (blocks - b));
      if (stop > grid_beats - 1) stop = grid_beats - 1;
      first.push_back(start);
      last.push_back(stop);
      if (stop < grid_beats - 1 && $urandom_range(0, 1) == 0) start = stop + 1;
      else start = stop;
    end
    for (int b = 0; b < blocks; b++) begin
      int id;
      new_block(1'b1, grid, ($urandom_range(0, 3) == 0) ? $urandom_range(1, 31) : $urandom_range(32, 60000), id);
      add_run(id, first[b], last[b], longest);
      command_fields_check(id);
      if (!longest) begin
        add_errors(id);
        add_abort(id, block_beats[id]);
      end
      ids.push_back(id);
    end
    for (int r = 0; r < reloads; r++) begin
      int from;
      int id;
      int beat;
      from = $urandom_range(0, blocks - 1);
      new_block(1'b1, grid, block_e[ids[from]], id);
      block_reload[id] = 1'b1;
      beat = first[from];
      while (beat <= last[from]) begin
        int run_end;
        run_end = beat + $urandom_range(0, 40);
        if (run_end > last[from]) run_end = last[from];
        add_run(id, beat, run_end, 1'b0);
        beat = run_end + 1 + $urandom_range(1, 20);
      end
      command_fields_check(id);
      add_errors(id);
      add_abort(id, block_beats[id]);
    end
  endtask

  // Commands stay inside the grid and a page, and every block has one
  task automatic command_fields_check(input int id);
    if (block_commands[id] == 0) fail($sformatf("block %0d has no command", id));
    for (int c = block_command_base[id]; c < block_command_base[id] + block_commands[id]; c++) begin
      if (command_length[c] < 1 || command_length[c] > BURST_MAX) fail("command length");
      if (command_length[c] > page_room(id, command_beat[c])) fail("command across a page");
    end
  endtask

  task automatic add_plain_block(input int e, input bit near_page);
    int id;
    logic [ADDR_W-1:0] addr;
    addr = near_page ? fresh_addr(e) : fresh_addr(e) + ADDR_W'($urandom_range(0, 31));
    new_block(1'b0, addr, e, id);
    add_errors(id);
    add_abort(id, (e + 31) / 32);
  endtask

  task automatic make_blocks();
    int edge_bits[2] = '{21, 32};
    block_count = 0;
    command_count = 0;
    beat_count = 0;
    salt = $urandom();
    next_addr = {8'h2A, 32'($urandom()) & 32'hFFFF_F000};

    // UCI jobs of every size, one to four blocks, mixed with plain blocks
    repeat (70) begin
      case ($urandom_range(
          0, 5
      ))
        0, 1: add_plain_block($urandom_range(1, 4000), $urandom_range(0, 1) == 1);
        2: add_uci_job($urandom_range(1, 8), $urandom_range(1, 2), $urandom_range(0, 1), 1'b0);
        default: add_uci_job($urandom_range(20, 500), $urandom_range(1, 4), $urandom_range(0, 2), 1'b0);
      endcase
    end

    // Long grids whose commands all take the most beats allowed
    add_uci_job(700, 2, 0, 1'b1);
    add_plain_block(5000, 1'b1);
    add_uci_job(900, 3, 1, 1'b1);

    // Grids across a 2 MB and a 4 GB edge, where a command's address carries
    // past the beat count's reach
    foreach (edge_bits[i]) begin
      next_addr = ((next_addr >> edge_bits[i]) + 1'b1 << edge_bits[i]) - ADDR_W'($urandom_range(3000, 9000));
      add_uci_job($urandom_range(400, 700), 2, 1, 1'b0);
    end

    // Deadline stops in the cycle after dispatch, which most often come
    // before the walker takes the request
    repeat (6) begin
      add_uci_job($urandom_range(4, 40), 1, 0, 1'b0);
      block_abort_on[block_count-1] = ABORT_DELAY;
      block_abort_at[block_count-1] = 0;
      add_plain_block($urandom_range(1, 400), 1'b0);
    end

    // Rate part: plain and UCI blocks of the same beats, back to back
    for (int i = 0; i < RATE_BLOCKS; i++) begin
      int id;
      if (i % 2 == 0) begin
        new_block(1'b0, fresh_addr(RATE_BEATS * BEAT_BYTES) & ~ADDR_W'(31), RATE_BEATS * BEAT_BYTES, id);
      end else begin
        new_block(1'b1, fresh_addr(RATE_BEATS * BEAT_BYTES) & ~ADDR_W'(31), 1000, id);
        add_run(id, 0, RATE_BEATS - 1, 1'b1);
      end
      block_rate[id] = 1'b1;
    end
    $display("%0d blocks, %0d fetch commands, %0d UCI beats, %0d errored lines", block_count, command_count, beat_count, error_line.size());
  endtask

  function automatic cb_t block_cb(input int id);
    cb_t cb;
    cb = '0;
    cb.tag = TAG_W'(id * 7 + 3);
    cb.ue = UE_W'(id * 5 + 1);
    cb.cb = C_W'(id);
    cb.c = C_W'(4);
    cb.qm = 4'd2;
    cb.layers = 3'd1;
    cb.uci = block_uci[id];
    cb.reload = block_reload[id];
    cb.e = E_W'(block_e[id]);
    cb.e_max = E_W'(block_e[id]);
    cb.llr_addr = block_addr[id];
    cb.scale = SCALE_W'(block_shift[id]);
    return cb;
  endfunction

  // Run state
  int request_queue[$];
  int plain_queue[$];
  int llr_queue[$];
  int next_block;
  int dispatch_block;
  bit buffer_busy[STAGE_BUFFERS];
  int buffer_block[STAGE_BUFFERS];
  bit block_aborted[MAX_BLOCKS];
  bit block_requested[MAX_BLOCKS];
  bit abort_armed[MAX_BLOCKS];
  longint abort_cycle[MAX_BLOCKS];
  longint abort_pulse[MAX_BLOCKS];
  longint first_cycle[MAX_BLOCKS];
  longint last_cycle[MAX_BLOCKS];
  int done_count;
  longint last_progress;
  bit rate_part;

  // Tallies of what the run reached
  int withdrawn;
  int unwalked_tails;
  int uci_cut;
  int uci_err_beats;
  int uci_tails;
  int plain_tails;
  int page_commands;
  int full_commands;
  int reload_gaps;
  int credit_waits;
  int max_in_flight;
  int in_flight;

  // Dispatch in block order, each into a free buffer at random
  assign reload_cursor.valid = dispatch.valid && dispatch.cb.uci && dispatch.cb.reload;
  assign reload_cursor.buffer = dispatch.buffer;
  assign reload_cursor.cursor = dispatch.valid ? block_cursor[dispatch_block] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.valid <= 1'b0;
    end else if (dispatch.valid && dispatch.ready) begin
      if (buffer_busy[dispatch.buffer])
        fail($sformatf("block %0d: dispatch into buffer %0d, busy with block %0d", dispatch_block, dispatch.buffer, buffer_block[dispatch.buffer]));
      buffer_busy[dispatch.buffer] = 1'b1;
      buffer_block[dispatch.buffer] = dispatch_block;
      abort_armed[dispatch_block] = block_abort_on[dispatch_block] == ABORT_DELAY;
      abort_cycle[dispatch_block] = cycle + longint'(block_abort_at[dispatch_block]);
      in_flight++;
      if (in_flight > max_in_flight) max_in_flight = in_flight;
      if (block_uci[dispatch_block]) request_queue.push_back(dispatch_block);
      else plain_queue.push_back(dispatch_block);
      llr_queue.push_back(dispatch_block);
      next_block <= next_block + 1;
      dispatch.valid <= 1'b0;
    end else if (!dispatch.valid && next_block < block_count) begin
      int free[$];
      free.delete();
      for (int b = 0; b < STAGE_BUFFERS; b++) begin
        if (!buffer_busy[b]) free.push_back(b);
      end
      if (block_rate[next_block] && !rate_part) begin
        // The rate part starts from an idle unit
        if (done_count == next_block) rate_part <= 1'b1;
      end else if (free.size() > 0 && (rate_part || $urandom_range(0, 3) != 0)) begin
        int buffer;
        buffer = free[$urandom_range(0, free.size()-1)];
        dispatch_block <= next_block;
        dispatch.valid <= 1'b1;
        dispatch.buffer <= BUF_W'(buffer);
        dispatch.cb <= block_cb(next_block);
        dispatch.err <= ERR_NONE;
        dispatch.ctx <= '0;
      end
    end
  end

  // Deadline stops, one-cycle pulses on the block's own buffer
  always @(posedge clk) begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      int id;
      id = buffer_block[b];
      ctl.abort_stage[b] <= 1'b0;
      if (rst_n && buffer_busy[b] && abort_armed[id] && cycle >= abort_cycle[id]) begin
        ctl.abort_stage[b] <= 1'b1;
        abort_armed[id] = 1'b0;
        block_aborted[id] = 1'b1;
        abort_pulse[id] = cycle;
      end
    end
  end

  // Commands taken, each due as the next AR
  typedef struct {
    logic [ADDR_W-1:0] addr;
    int length;
    int block;
  } command_t;
  command_t command_queue[$];

  // Testbench walker. It takes the requests in dispatch order, skipping only
  // blocks stopped before it took them, and sends each block's commands with
  // random gaps. A deadline stop of its block drops the rest of the commands.
  bit walking;
  int walk_block;
  int walk_command;
  logic [BUF_W-1:0] walk_buffer;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk.req_ready <= 1'b0;
      walk.fetch_valid <= 1'b0;
      walking = 1'b0;
    end else begin
      if (walking && ctl.abort_stage[walk_buffer]) begin
        if (walk.fetch_valid && walk.fetch_ready) fail($sformatf("block %0d: command taken in its deadline stop", walk_block));
        walking = 1'b0;
        walk.fetch_valid <= 1'b0;
      end else if (walking) begin
        if (walk.fetch_valid && walk.fetch_ready) begin
          record_command();
          if (walk.fetch_last) begin
            walking = 1'b0;
            walk.fetch_valid <= 1'b0;
          end else begin
            walk_command++;
            send_command(rate_part || $urandom_range(0, 3) != 0);
          end
        end else if (walk.fetch_valid) begin
          if (walk_command_blocked()) credit_waits++;
        end else begin
          send_command(rate_part || $urandom_range(0, 3) != 0);
        end
      end

      if (walk.req_valid && walk.req_ready) take_request();
      walk.req_ready <= !walking && !(walk.req_valid && walk.req_ready) && (rate_part || $urandom_range(0, 2) == 0);
    end
  end

  // A taken command, due on the AR port next
  task automatic record_command();
    command_t command;
    int c;
    c = block_command_base[walk_block] + walk_command;
    if (walk.fetch_beat != ly_uci_pkg::BEAT_W'(command_beat[c])) fail("walker state lost");
    command.addr = {grid_line(walk_block, command_beat[c]), 5'd0};
    command.length = command_length[c];
    command.block = walk_block;
    command_queue.push_back(command);
    if (command.length == BURST_MAX) full_commands++;
    if (command.length == page_room(walk_block, command_beat[c])) page_commands++;
    if (walk_command > 0 && command_beat[c] > command_beat[c-1] + command_length[c-1]) reload_gaps++;
  endtask

  function automatic bit walk_command_blocked();
    return u_llrin.req_busy && u_llrin.walk_taken && !u_llrin.req_abort && u_llrin.credit < walk.fetch_beats;
  endfunction

  task automatic send_command(input bit now);
    int c;
    c = block_command_base[walk_block] + walk_command;
    walk.fetch_valid <= now;
    walk.fetch_beat <= ly_uci_pkg::BEAT_W'(command_beat[c]);
    walk.fetch_beats <= ($clog2(BURST_MAX + 1))'(command_length[c]);
    walk.fetch_last <= walk_command + 1 == block_commands[walk_block];
  endtask

  task automatic take_request();
    int  id;
    cb_t cb;
    if (walking) fail("request taken while walking");
    forever begin
      if (request_queue.size() == 0) fail("walk request without a UCI block");
      id = request_queue.pop_front();
      cb = block_cb(id);
      if (walk.req_cb.tag == cb.tag && walk.req_cb.cb == cb.cb) break;
      if (!block_aborted[id]) fail($sformatf("block %0d: no walk request, and no deadline stop", id));
      withdrawn++;
    end
    cb = block_cb(id);
    if (walk.req_cb !== cb) fail($sformatf("block %0d: walk request carries another block", id));
    if (int'(walk.req_buffer) != buffer_of(id)) fail($sformatf("block %0d: walk request buffer %0d", id, walk.req_buffer));
    if (block_reload[id] && walk.req_cursor !== block_cursor[id]) fail($sformatf("block %0d: reload cursor not carried", id));
    block_requested[id] = 1'b1;
    walking = 1'b1;
    walk_block = id;
    walk_command = 0;
    walk_buffer = walk.req_buffer;
    send_command($urandom_range(0, 1) == 0);
  endtask

  function automatic int buffer_of(input int id);
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      if (buffer_busy[b] && buffer_block[b] == id) return b;
    end
    return -1;
  endfunction

  // AR checks: a UCI block's ARs are its commands, in order; a plain block's
  // bursts run from its first line to its last
  bit plain_open;
  logic [ADDR_W-6:0] plain_next;

  function automatic logic [ADDR_W-6:0] plain_last_line(input int id);
    logic [ADDR_W-1:0] last_byte;
    last_byte = block_addr[id] + ADDR_W'(block_e[id] - 1);
    return last_byte[ADDR_W-1:5];
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd.ar_valid && rd.ar_ready) begin
      logic [ADDR_W-6:0] line;
      line = rd.ar_addr[ADDR_W-1:5];
      if (rd.ar_addr[4:0] != '0) fail("unaligned AR");
      if (int'(rd.ar_len) >= BURST_MAX) fail("burst over 16 beats");
      if (int'(rd.ar_addr[11:0]) + (int'(rd.ar_len) + 1) * BEAT_BYTES > 4096) fail($sformatf("burst at %h crosses 4 KB", rd.ar_addr));
      if (command_queue.size() > 0) begin
        command_t command;
        command = command_queue.pop_front();
        if (rd.ar_addr != command.addr || int'(rd.ar_len) + 1 != command.length)
          fail($sformatf(
               "block %0d: AR at %h of %0d beats, command at %h of %0d", command.block, rd.ar_addr, rd.ar_len + 1, command.addr, command.length));
      end else begin
        if (!plain_open || line != plain_next) begin
          while (plain_queue.size() > 0 && line != block_addr[plain_queue[0]][ADDR_W-1:5]) begin
            if (!block_aborted[plain_queue[0]]) fail($sformatf("block %0d: reads cut short", plain_queue[0]));
            void'(plain_queue.pop_front());
          end
          if (plain_queue.size() == 0) fail($sformatf("AR at %h belongs to no block", rd.ar_addr));
          plain_open = 1'b1;
        end
        if (line + (ADDR_W - 5)'(rd.ar_len) > plain_last_line(plain_queue[0])) fail("AR past the block");
        plain_next = line + (ADDR_W - 5)'(rd.ar_len) + 1'b1;
        if (plain_next > plain_last_line(plain_queue[0])) begin
          void'(plain_queue.pop_front());
          plain_open = 1'b0;
        end
      end
    end
  end

  // Memory: bursts in order after a random latency (a fixed 200 cycles and a
  // beat every cycle in the rate part), errored lines with junk data
  typedef struct {
    logic [ADDR_W-6:0] line;
    int beats;
    longint due;
  } burst_t;
  burst_t bursts[$];
  int burst_beat;
  int outstanding;

  always @(posedge clk) begin
    rd.ar_ready <= rate_part || $urandom_range(0, 3) != 0;
    if (rst_n && rd.ar_valid && rd.ar_ready) begin
      burst_t burst;
      burst.line = rd.ar_addr[ADDR_W-1:5];
      burst.beats = int'(rd.ar_len) + 1;
      burst.due = cycle + (rate_part ? longint'(LATENCY_MAX) : longint'($urandom_range(1, LATENCY_MAX)));
      bursts.push_back(burst);
      outstanding++;
      if (outstanding > int'(QUOTA_RD_LLR)) fail("more than 16 bursts outstanding");
    end
  end

  always @(posedge clk) begin
    rd.r_valid <= 1'b0;
    rd.r_last  <= 1'b0;
    rd.r_err   <= 1'b0;
    if (rst_n && bursts.size() > 0 && bursts[0].due <= cycle && (rate_part || $urandom_range(0, 7) != 0)) begin
      logic [ADDR_W-6:0] line;
      line = bursts[0].line + (ADDR_W - 5)'(burst_beat);
      rd.r_valid <= 1'b1;
      rd.r_err   <= error_line.exists(line);
      rd.r_data  <= error_line.exists(line) ? {8{$urandom()}} : memory_line(line);
      if (burst_beat + 1 == bursts[0].beats) begin
        rd.r_last <= 1'b1;
        burst_beat = 0;
        outstanding--;
        void'(bursts.pop_front());
      end else begin
        burst_beat++;
      end
    end
  end

  // LLR stream against the expected beats of each block, in dispatch order.
  // A stopped block ends with the tail beat, unless its last beat had left
  // before the stop. The unit sees the pulse one cycle after we raise it, and
  // a beat it makes in that cycle shows on the port in the next.
  int llr_beat;
  bit llr_hold;
  bit beat_seen;
  longint beat_since;

  always @(posedge clk) begin
    if (!rst_n) begin
      llr.ready <= 1'b0;
      llr_hold = 1'b0;
    end else begin
      if (!rate_part && $urandom_range(0, 199) == 0) llr_hold = !llr_hold;
      llr.ready <= rate_part || (!llr_hold && $urandom_range(0, 5) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && llr.valid && !beat_seen) begin
      beat_seen  = 1'b1;
      beat_since = cycle;
    end
    if (rst_n && llr.valid && llr.ready) begin
      int id;
      int expected_beats;
      cb_t expected_cb;
      beat_seen = 1'b0;
      if (llr_queue.size() == 0) fail("LLR beat without a block");
      id = llr_queue[0];
      last_progress <= cycle;
      // A UCI block that the walker never took ends with a tail that ly_uci
      // must pass on like one of a block without UCI, because it holds nothing
      // of that block and would take the tail as the stop of another
      expected_cb = block_cb(id);
      if (block_uci[id] && !block_requested[id]) begin
        if (llr.count != '0) fail($sformatf("block %0d: LLR beat of a block that the walker never took", id));
        if (llr.cb.uci) fail($sformatf("block %0d: tail of a block that the walker never took is sent as a UCI beat", id));
        expected_cb.uci = 1'b0;
        unwalked_tails++;
      end
      if (llr.cb !== expected_cb || int'(llr.buffer) != buffer_of(id)) fail($sformatf("block %0d: beat carries another block", id));
      if (llr.first != (llr_beat == 0)) fail($sformatf("block %0d: first flag on beat %0d", id, llr_beat));
      if (llr_beat == 0) first_cycle[id] = cycle;
      expected_beats = block_uci[id] ? block_beats[id] : (block_e[id] + 31) / 32;
      if (llr.count == '0) begin
        if (!llr.last || !llr.err) fail($sformatf("block %0d: empty beat that does not end the block", id));
        if (!block_aborted[id]) fail($sformatf("block %0d: tail beat without a deadline stop", id));
        if (block_uci[id]) begin
          uci_tails++;
          if (llr_beat > 0) uci_cut++;
        end else begin
          plain_tails++;
        end
        finish_block(id);
      end else begin
        if (llr_beat >= expected_beats) fail($sformatf("block %0d: too many beats", id));
        if (block_aborted[id] && beat_since > abort_pulse[id] + 2) fail($sformatf("block %0d: beat %0d sent after its deadline stop", id, llr_beat));
        if (block_uci[id]) check_uci_beat(id);
        else check_plain_beat(id, expected_beats);
        if (llr.last != (llr_beat + 1 == expected_beats)) fail($sformatf("block %0d: last flag on beat %0d", id, llr_beat));
        if (block_abort_on[id] == ABORT_BEATS && llr_beat + 1 == block_abort_at[id] && buffer_of(id) >= 0) begin
          abort_armed[id] = 1'b1;
          abort_cycle[id] = cycle + longint'($urandom_range(0, 3));
        end
        if (llr.last) finish_block(id);
        else llr_beat++;
      end
    end
  end

  task automatic check_uci_beat(input int id);
    logic [ADDR_W-6:0] line;
    bit bad;
    line = grid_line(id, beat_index[block_beat_base[id]+llr_beat]);
    bad = error_line.exists(line);
    if (int'(llr.count) != LLRS_PER_CYCLE) fail($sformatf("block %0d beat %0d: count %0d", id, llr_beat, llr.count));
    if (llr.err != bad) fail($sformatf("block %0d beat %0d: err %0d, expected %0d", id, llr_beat, llr.err, bad));
    if (bad) uci_err_beats++;
    for (int j = 0; j < LLRS_PER_CYCLE; j++) begin
      logic [CH_W-1:0] expected;
      expected = bad ? '0 : expected_llr(memory_byte(line, j), block_shift[id]);
      if (llr.llr[j] !== expected)
        fail($sformatf(
             "block %0d beat %0d (grid beat %0d) LLR %0d: %0d, expected %0d",
             id,
             llr_beat,
             beat_index[block_beat_base[id]+llr_beat],
             j,
             $signed(
                 llr.llr[j]
             ),
             $signed(
                 expected
             )
             ));
    end
  endtask

  task automatic check_plain_beat(input int id, input int expected_beats);
    int count;
    bit any_bad;
    count = block_e[id] - LLRS_PER_CYCLE * llr_beat;
    if (count > LLRS_PER_CYCLE) count = LLRS_PER_CYCLE;
    if (int'(llr.count) != count) fail($sformatf("block %0d beat %0d: count %0d, expected %0d", id, llr_beat, llr.count, count));
    for (int j = 0; j < count; j++) begin
      logic [ADDR_W-1:0] addr;
      logic [  CH_W-1:0] expected;
      addr = block_addr[id] + ADDR_W'(LLRS_PER_CYCLE * llr_beat + j);
      expected = error_line.exists(addr[ADDR_W-1:5]) ? '0 : expected_llr(memory_byte(addr[ADDR_W-1:5], int'(addr[4:0])), block_shift[id]);
      if (llr.llr[j] !== expected)
        fail($sformatf("block %0d beat %0d LLR %0d: %0d, expected %0d", id, llr_beat, j, $signed(llr.llr[j]), $signed(expected)));
    end
    any_bad = 1'b0;
    for (logic [ADDR_W-6:0] line = block_addr[id][ADDR_W-1:5]; line <= plain_last_line(id); line++) begin
      if (error_line.exists(line)) any_bad = 1'b1;
    end
    if (llr.err != (llr_beat + 1 == expected_beats && any_bad)) fail($sformatf("block %0d beat %0d: err %0d", id, llr_beat, llr.err));
  endtask

  task automatic finish_block(input int id);
    int buffer;
    buffer = buffer_of(id);
    if (buffer < 0) fail($sformatf("block %0d: finished without its buffer", id));
    buffer_busy[buffer] = 1'b0;
    void'(llr_queue.pop_front());
    llr_beat = 0;
    last_cycle[id] = cycle;
    abort_armed[id] = 1'b0;
    in_flight--;
    done_count++;
    if (block_uci[id] && !block_aborted[id] && !block_requested[id]) fail($sformatf("block %0d: finished without a walk request", id));
  endtask

  // Beats a cycle of the rate part's plain and UCI blocks, each from its
  // first beat to its last
  task automatic report_rate();
    longint cycles[2];
    longint beats[2];
    real pace[2];
    cycles = '{0, 0};
    beats = '{0, 0};
    for (int id = 0; id < block_count; id++) begin
      if (block_rate[id]) begin
        int kind;
        kind = block_uci[id] ? 1 : 0;
        cycles[kind] += last_cycle[id] - first_cycle[id] + 1;
        beats[kind] += RATE_BEATS;
      end
    end
    for (int k = 0; k < 2; k++) pace[k] = real'(beats[k]) / real'(cycles[k]);
    $display("rate part at %0d cycles of memory latency: plain blocks %0.3f beats a cycle, UCI blocks %0.3f beats a cycle", LATENCY_MAX, pace[0],
             pace[1]);
    if (pace[1] < RATE_SHARE * pace[0]) fail($sformatf("UCI blocks below %0.2f of the plain blocks' beats a cycle", RATE_SHARE));
  endtask

  // Sequence, watchdog and summary
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    next_block = 0;
    dispatch_block = 0;
    done_count = 0;
    rate_part = 1'b0;
    withdrawn = 0;
    unwalked_tails = 0;
    uci_cut = 0;
    uci_err_beats = 0;
    uci_tails = 0;
    plain_tails = 0;
    page_commands = 0;
    full_commands = 0;
    reload_gaps = 0;
    credit_waits = 0;
    max_in_flight = 0;
    in_flight = 0;
    burst_beat = 0;
    outstanding = 0;
    llr_beat = 0;
    plain_open = 1'b0;
    walking = 1'b0;
    beat_seen = 1'b0;
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      buffer_busy[b] = 1'b0;
      buffer_block[b] = 0;
      ctl.abort_stage[b] = 1'b0;
    end
    dispatch.valid = 1'b0;
    dispatch.cb = '0;
    dispatch.buffer = '0;
    dispatch.ctx = '0;
    dispatch.err = ERR_NONE;
    walk.req_ready = 1'b0;
    walk.fetch_valid = 1'b0;
    walk.fetch_beat = '0;
    walk.fetch_beats = '0;
    walk.fetch_last = 1'b0;
    rd.ar_ready = 1'b0;
    rd.r_valid = 1'b0;
    rd.r_last = 1'b0;
    rd.r_err = 1'b0;
    rd.r_data = '0;
    llr.ready = 1'b0;
    make_blocks();
    for (int i = 0; i < block_count; i++) begin
      block_aborted[i] = 1'b0;
      block_requested[i] = 1'b0;
      abort_armed[i] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = 0;
    forever begin
      @(posedge clk);
      if (done_count == block_count) break;
      if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog: the run did not finish");
      if (cycle - last_progress > longint'(STALL_CYCLES)) fail($sformatf("watchdog: no progress, %0d of %0d blocks done", done_count, block_count));
    end
    repeat (4) @(posedge clk);
    if (llr.valid || rd.ar_valid || walk.req_valid || bursts.size() > 0) fail("activity after the last block");
    $display("deadline stops: %0d UCI blocks ended by the tail beat (%0d after some of their beats, %0d never walked), %0d plain blocks, %0d walk requests withdrawn",
             uci_tails, uci_cut, unwalked_tails, plain_tails, withdrawn);
    $display("commands: %0d of 16 beats, %0d ending at a 4 KB edge, %0d after a reload gap, %0d cycles held by the return-buffer credit",
             full_commands, page_commands, reload_gaps, credit_waits);
    $display("%0d UCI beats with a read error, at most %0d blocks in the unit at once", uci_err_beats, max_in_flight);
    if (uci_cut == 0 || uci_tails == uci_cut || plain_tails == 0 || withdrawn == 0 || unwalked_tails == 0) fail("a kind of deadline stop was not reached");
    if (full_commands == 0 || page_commands == 0 || reload_gaps == 0 || credit_waits == 0) fail("a kind of command was not reached");
    if (uci_err_beats == 0 || max_in_flight != STAGE_BUFFERS) fail("read errors or a full unit were not reached");
    report_rate();
    $display("PASS: %0d blocks", block_count);
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
