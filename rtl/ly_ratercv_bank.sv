// Half of every staging buffer (the even or the odd words) with its
// read-modify-write pipeline. Each sub-stream has its own small queue, and we
// take the oldest head (then the lowest sub-stream) each cycle, so the adds to
// one word keep the order of the steps that closed them. Ages in steps are kept
// per queued word beside the queues. The pick is registered before it reads the
// RAM, and the two results in flight are forwarded to the add, so back-to-back
// words on one address count.
module ly_ratercv_bank
  import ly_pkg::*;
#(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned ROWS = 408,
    parameter int unsigned AGE_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Words from the sub-streams
    input logic [STREAMS-1:0] push_valid,
    input logic [$clog2(ROWS)-1:0] push_row[STREAMS],
    input logic [STREAMS-1:0][LLRS_PER_CYCLE-1:0][CH_W-1:0] push_data,
    input logic [BUF_W-1:0] push_buffer,
    input logic step,
    output logic [STREAMS-1:0] full,

    // Valid bits of one buffer cleared at the start of a code block
    input logic clear,
    input logic [BUF_W-1:0] clear_buffer,

    // Stage read port, data one cycle after the request
    input logic read_en,
    input logic [BUF_W-1:0] read_buffer,
    input logic [$clog2(ROWS)-1:0] read_row,
    output logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] read_data,

    // Word added into a buffer, for the code block's drain count
    output logic commit_valid,
    output logic [BUF_W-1:0] commit_buffer
);

  localparam int unsigned BANK_ROW_W = $clog2(ROWS);
  localparam int unsigned WORD_BITS = LLRS_PER_CYCLE * CH_W;
  localparam int unsigned ENTRY_W = BUF_W + BANK_ROW_W + WORD_BITS;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned BUFFER_SLOTS = 1 << BUF_W;
  localparam int unsigned ROW_SLOTS = 1 << BANK_ROW_W;

  logic [STREAMS-1:0] queue_ready;
  logic [STREAMS-1:0] queue_valid;
  logic [STREAMS-1:0] queue_pop;
  logic [ENTRY_W-1:0] queue_head[STREAMS];
  logic [LEVEL_W-1:0] queue_level[STREAMS];

  // Steps since each queued word was pushed, modulo the age width
  logic [AGE_W-1:0] head_age[STREAMS];
  logic [AGE_W-1:0] second_age[STREAMS];

  logic pick_valid;
  logic [BUF_W-1:0] pick_buffer;
  logic [BANK_ROW_W-1:0] pick_row;
  logic [ENTRY_W-1:0] pick_head;

  // The valid bits and read data are read through views that span every
  // value of the buffer and row indices. Slots past the last buffer or row
  // read as unwritten words of zero.
  logic [STAGE_BUFFERS-1:0][ROWS-1:0] word_valid;
  logic [BUFFER_SLOTS-1:0][ROW_SLOTS-1:0] valid_view;
  logic [STAGE_BUFFERS-1:0] ram_read;
  logic [BANK_ROW_W-1:0] ram_read_row[STAGE_BUFFERS];
  logic [LLRS_PER_CYCLE*APP_W-1:0] ram_data[BUFFER_SLOTS];
  logic [STAGE_BUFFERS-1:0] ram_write;

  // Read-modify-write stages: issue, add, write, and the word written last cycle
  logic issue_valid;
  logic [BUF_W-1:0] issue_buffer;
  logic [STAGE_BUFFERS-1:0] issue_read;
  logic [BANK_ROW_W-1:0] issue_row;
  // Copies that drive only macro pins, kept apart from their equals
  (* keep *) logic [BANK_ROW_W-1:0] issue_ram_row[STAGE_BUFFERS];
  logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] issue_llr;
  logic add_valid;
  logic add_from_write;
  logic add_from_late;
  logic add_from_ram;
  logic [BUF_W-1:0] add_buffer;
  logic [BANK_ROW_W-1:0] add_row;
  logic [LLRS_PER_CYCLE-1:0][CH_W-1:0] add_llr;
  logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] add_old;
  logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] add_sum;
  logic write_valid;
  logic [BUF_W-1:0] write_buffer;
  logic [BANK_ROW_W-1:0] write_row;
  (* keep *) logic [BANK_ROW_W-1:0] write_ram_row;
  logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] write_data;
  logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] late_data;

  logic [BUF_W-1:0] stage_buffer;
  logic stage_word_valid;

  // Per sub-stream queues
  for (genvar s = 0; s < STREAMS; s++) begin : g_queue
    ly_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(push_valid[s]),
        .in_ready(queue_ready[s]),
        .in_data({push_buffer, push_row[s], push_data[s]}),
        .out_valid(queue_valid[s]),
        .out_ready(queue_pop[s]),
        .out_data(queue_head[s]),
        .level(queue_level[s])
    );
    assign full[s] = !queue_ready[s];
  end

  // Ages count up with every step, so the pick compares flops rather than
  // subtracting each head's stamp from a counter of wide fanout. The pop only
  // selects which age moves to the head, and a new word starts at zero. Two
  // ages per queue cover its two words.
  always_ff @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [AGE_W-1:0] fresh;
      fresh = AGE_W'(step);
      second_age[s] <= (push_valid[s] && queue_ready[s]) ? fresh : second_age[s] + fresh;
      if (queue_pop[s] && queue_level[s] == LEVEL_W'(QUEUE_DEPTH)) head_age[s] <= second_age[s] + fresh;
      else if (queue_pop[s] || queue_level[s] == '0) head_age[s] <= fresh;
      else head_age[s] <= head_age[s] + fresh;
    end
  end

  // Oldest head first, then the lowest sub-stream. Pairs are compared in a
  // tree, and the right one wins only when it is strictly older. Each node
  // carries its head and a one-hot pop along, so that no mux or decode by the
  // picked index follows the last compare.
  always_comb begin
    logic [STREAMS-1:0] node_valid;
    logic [AGE_W-1:0] node_age[STREAMS];
    logic [STREAMS-1:0] node_pop[STREAMS];
    logic [ENTRY_W-1:0] node_head[STREAMS];
    for (int s = 0; s < STREAMS; s++) begin
      node_valid[s] = queue_valid[s];
      node_age[s]   = head_age[s];
      node_pop[s]   = STREAMS'(1) << s;
      node_head[s]  = queue_head[s];
    end
    for (int level = 1; level <= STREAM_W; level++) begin
      for (int n = 0; n < (STREAMS >> level); n++) begin
        logic take_right;
        take_right = node_valid[2*n+1] && (!node_valid[2*n] || node_age[2*n+1] > node_age[2*n]);
        node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
        node_age[n] = take_right ? node_age[2*n+1] : node_age[2*n];
        node_pop[n] = take_right ? node_pop[2*n+1] : node_pop[2*n];
        node_head[n] = take_right ? node_head[2*n+1] : node_head[2*n];
      end
    end
    pick_valid = node_valid[0];
    pick_head = node_head[0];
    queue_pop = pick_valid ? node_pop[0] : '0;
    pick_buffer = pick_head[ENTRY_W-1-:BUF_W];
    pick_row = pick_head[WORD_BITS+:BANK_ROW_W];
  end

  // Issue register. The pick tree is too slow to drive the RAM's read port in
  // its own cycle, so the read goes out a cycle later. The forwarding below
  // does not change, because it counts from the read. The rows that drive
  // macro pins are copies of their own, one per buffer, so that the compares
  // don't wait for the slow edges of those wide nets.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_read  <= '0;
    end else begin
      issue_valid <= pick_valid;
      for (int b = 0; b < STAGE_BUFFERS; b++) issue_read[b] <= pick_valid && pick_buffer == BUF_W'(b);
    end
  end

  always_ff @(posedge clk) begin
    issue_buffer <= pick_buffer;
    issue_row <= pick_row;
    for (int b = 0; b < STAGE_BUFFERS; b++) issue_ram_row[b] <= pick_row;
    issue_llr <= pick_head[WORD_BITS-1:0];
  end

  // RAM read ports: the stage port owns the buffer that is in phase 2
  always_comb begin
    for (int b = 0; b < STAGE_BUFFERS; b++) begin
      ram_read[b] = (read_en && read_buffer == BUF_W'(b)) || issue_read[b];
      ram_read_row[b] = (read_en && read_buffer == BUF_W'(b)) ? read_row : issue_ram_row[b];
    end
  end

  for (genvar b = 0; b < STAGE_BUFFERS; b++) begin : g_ram
    ly_ram_1r1w #(
        .WIDTH(LLRS_PER_CYCLE * APP_W),
        .DEPTH(ROWS),
        // A read that meets the write of its word takes the late result instead
        .HOLD_READ(1'b0),
        .READ_OLD(1'b0)
    ) u_ram (
        .clk(clk),
        .rd_en(ram_read[b]),
        .rd_addr(ram_read_row[b]),
        .rd_data(ram_data[b]),
        .wr_en(ram_write[b]),
        .wr_addr(write_ram_row),
        .wr_data(write_data)
    );
  end

  for (genvar b = STAGE_BUFFERS; b < BUFFER_SLOTS; b++) begin : g_spare
    assign ram_data[b] = '0;
  end

  // Old word: forwarded result, RAM data, or zero for an unwritten word. The
  // choice is made in the issue cycle against the stages that will be one
  // further on. A valid bit that the late write sets meanwhile needs no look,
  // because that write is forwarded, and no buffer with a word in flight is
  // cleared.
  always_ff @(posedge clk) begin
    add_from_write <= add_valid && add_buffer == issue_buffer && add_row == issue_row;
    add_from_late <= write_valid && write_buffer == issue_buffer && write_row == issue_row;
    add_from_ram <= valid_view[issue_buffer][issue_row];
  end

  always_comb begin
    if (add_from_write) add_old = write_data;
    else if (add_from_late) add_old = late_data;
    else if (add_from_ram) add_old = ram_data[add_buffer];
    else add_old = '0;
  end

  always_comb begin
    for (int i = 0; i < LLRS_PER_CYCLE; i++) begin
      logic signed [APP_W:0] total;
      total = (APP_W + 1)'(signed'(add_old[i])) + (APP_W + 1)'(signed'(add_llr[i]));
      if (total > (APP_W + 1)'(APP_MAX)) add_sum[i] = APP_W'(APP_MAX);
      else if (total < -(APP_W + 1)'(APP_MAX)) add_sum[i] = APP_W'(-APP_MAX);
      else add_sum[i] = total[APP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid   <= 1'b0;
      write_valid <= 1'b0;
      ram_write   <= '0;
    end else begin
      add_valid   <= issue_valid;
      write_valid <= add_valid;
      for (int b = 0; b < STAGE_BUFFERS; b++) ram_write[b] <= add_valid && add_buffer == BUF_W'(b);
    end
  end

  always_ff @(posedge clk) begin
    add_buffer <= issue_buffer;
    add_row <= issue_row;
    add_llr <= issue_llr;
    write_buffer <= add_buffer;
    write_row <= add_row;
    write_ram_row <= add_row;
    write_data <= add_sum;
    late_data <= write_data;
  end

  // Word valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= '0;
    end else begin
      if (write_valid) word_valid[write_buffer][write_row] <= 1'b1;
      if (clear) word_valid[clear_buffer] <= '0;
    end
  end

  always_comb begin
    valid_view = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) valid_view[b] = ROW_SLOTS'(word_valid[b]);
  end

  // Stage read: unwritten words read as zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_buffer <= '0;
      stage_word_valid <= 1'b0;
    end else if (read_en) begin
      stage_buffer <= read_buffer;
      stage_word_valid <= valid_view[read_buffer][read_row];
    end
  end
  assign read_data = stage_word_valid ? ram_data[stage_buffer] : '0;

  // A word counts as landed at its add, as it did before the issue register
  // came in, so the staged report keeps its cycle. Its write follows a cycle
  // later, while the report is still on its way, and the checker asserts that
  // no stage read or clear of its buffer meets it.
  assign commit_valid = add_valid;
  assign commit_buffer = add_buffer;

endmodule
