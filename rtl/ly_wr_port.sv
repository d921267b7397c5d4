// Result write port: takes whole bursts from the data, status and completion sources round-robin
// and issues them on the memory arbiter's write port within the results quota. A burst marked
// drop gets no AW, and its beats are discarded in turn. Every burst, issued or dropped, is
// retired in issue order once its response is in, so the tracker sees one event a cycle at most.
module ly_wr_port
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   burst_valid[SOURCES],
    output logic   burst_ready[SOURCES],
    input  burst_t burst      [SOURCES],
    input  logic   beat_valid [SOURCES],
    output logic   beat_ready [SOURCES],
    input  beat_t  beat       [SOURCES],

    ly_wr_if.req wr,

    output logic    retire_valid,
    output retire_t retire
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUOTA_W = $clog2(QUOTA_WR_RESULT + 1);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    wr_src_e src;
    logic drop;
  } order_t;

  // Source choice, round-robin from the one after the last grant
  logic [1:0] last_grant;
  logic [1:0] choice;
  logic choice_valid;
  logic [QUOTA_W-1:0] outstanding;
  logic aw_busy;
  logic order_in_ready;
  logic retire_in_ready;
  logic grant;
  burst_t chosen;

  logic [3:0] eligible;

  always_comb begin
    eligible = '0;
    for (int s = 0; s < SOURCES; s++) begin
      eligible[s] = burst_valid[s] && (burst[s].drop || ((outstanding < QUOTA_W'(QUOTA_WR_RESULT)) && !aw_busy));
    end
  end

  always_comb begin
    choice = last_grant;
    choice_valid = 1'b0;
    for (int step = SOURCES; step >= 1; step--) begin
      logic [1:0] source;
      source = rotate(last_grant, 2'(step), 3'(SOURCES));
      if (eligible[source]) begin
        choice = source;
        choice_valid = 1'b1;
      end
    end
  end

  always_comb begin
    chosen = burst[0];
    for (int s = 1; s < SOURCES; s++) if (choice == 2'(s)) chosen = burst[s];
  end
  assign grant = rst_n && choice_valid && order_in_ready && retire_in_ready;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) burst_ready[s] = grant && (choice == 2'(s));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_grant <= 2'(SOURCES - 1);
    else if (grant) last_grant <= choice;
  end

  // Address channel, held until taken
  logic aw_pending;

  assign aw_busy = aw_pending && !wr.aw_ready;
  assign wr.aw_valid = rst_n && aw_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) aw_pending <= 1'b0;
    else if (grant && !chosen.drop) aw_pending <= 1'b1;
    else if (wr.aw_ready) aw_pending <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (grant && !chosen.drop) begin
      wr.aw_addr <= chosen.addr;
      wr.aw_len  <= LEN_W'(chosen.len);
    end
  end

  // Data order, one entry a burst
  logic order_valid;
  order_t order_head;
  logic order_pop;
  logic [QUEUE_LEVEL_W-1:0] order_level_unused;

  ly_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant),
      .in_ready(order_in_ready),
      .in_data({choice, chosen.drop}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .level(order_level_unused)
  );

  // Write data from the source at the head of the order; dropped beats are consumed unseen
  beat_t head_beat;
  logic  head_beat_valid;
  logic  beat_take;

  always_comb begin
    head_beat = beat[0];
    head_beat_valid = order_valid && beat_valid[0];
    for (int s = 1; s < SOURCES; s++) begin
      if (order_head.src == wr_src_e'(s)) begin
        head_beat = beat[s];
        head_beat_valid = order_valid && beat_valid[s];
      end
    end
  end
  assign wr.w_valid = rst_n && head_beat_valid && !order_head.drop;
  assign wr.w_data  = head_beat.data;
  assign wr.w_strb  = head_beat.strb;
  assign wr.w_last  = head_beat.last;
  assign beat_take  = rst_n && head_beat_valid && (order_head.drop || wr.w_ready);
  assign order_pop  = beat_take && head_beat.last;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) beat_ready[s] = beat_take && (order_head.src == wr_src_e'(s));
  end

  // Responses, kept until their burst reaches the head of the retire queue
  logic resp_valid;
  logic resp_err;
  logic resp_pop;
  logic resp_in_ready_unused;
  logic [QUOTA_W-1:0] resp_level_unused;

  ly_fifo #(
      .WIDTH(1),
      .DEPTH(QUOTA_WR_RESULT)
  ) u_resp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wr.b_valid),
      .in_ready(resp_in_ready_unused),
      .in_data(wr.b_err),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data(resp_err),
      .level(resp_level_unused)
  );

  // Retire queue in issue order
  retire_t retire_in;
  retire_t retire_head;
  logic retire_head_valid;
  logic retire_pop;
  logic [QUEUE_LEVEL_W-1:0] retire_level_unused;

  always_comb begin
    retire_in = '0;
    retire_in.src = wr_src_e'(choice);
    retire_in.tag = chosen.tag;
    retire_in.ue = chosen.ue;
    retire_in.slot = chosen.slot;
    retire_in.drop = chosen.drop;
    retire_in.cb_end = chosen.cb_end;
    retire_in.records = chosen.records;
  end

  ly_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_retire_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant),
      .in_ready(retire_in_ready),
      .in_data(retire_in),
      .out_valid(retire_head_valid),
      .out_ready(retire_pop),
      .out_data(retire_head),
      .level(retire_level_unused)
  );

  assign retire_pop = retire_head_valid && (retire_head.drop || resp_valid);
  assign resp_pop   = retire_head_valid && !retire_head.drop && resp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) retire_valid <= 1'b0;
    else retire_valid <= retire_pop;
  end

  always_ff @(posedge clk) begin
    if (retire_pop) begin
      retire <= retire_head;
      retire.err <= !retire_head.drop && resp_err;
    end
  end

  // The quota slot is held until the burst retires, which bounds the response queue
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + QUOTA_W'(grant && !chosen.drop) - QUOTA_W'(resp_pop);
  end

endmodule
