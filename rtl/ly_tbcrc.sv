// Transport-block CRC check, combined from the partial CRCs of code blocks that finish in any order.
// Each partial is multiplied by x^k mod g(x), where k counts the payload bits after its code block,
// using the LSB-first square-and-multiply method with a table of x^(2^j) mod g(x) in place of the
// squarings ("Construction of basic operators over GF(2^m)", chapter 4). We take three bits of k per
// pipeline stage, so a partial can enter every cycle, and XOR the product into the job's accumulator,
// a RAM word per tag. The verdict goes out when the job's last partial has been folded in.
//
// Only CRC24A jobs are multiplied. A CRC16 job always has a single code block, so its k is zero and
// its partial passes through as the remainder of the whole transport block.
module ly_tbcrc
  import ly_pkg::*;
#(
    parameter int unsigned DEGREE = ly_tbcrc_pkg::CRC24A_DEGREE,
    parameter logic [ly_tbcrc_pkg::CRC_W-1:0] POLY = ly_tbcrc_pkg::CRC24A_POLY,
    parameter logic [ly_tbcrc_pkg::CRC_W-1:0] POWERS[ly_tbcrc_pkg::POWERS] = ly_tbcrc_pkg::CRC24A_POWERS
) (
    input logic clk,
    input logic rst_n,
    ly_pcrc_if.dst pcrc,
    ly_tag_if.dst tag_free,
    ly_verdict_if.src verdict
);

  localparam int unsigned CRC_W = ly_tbcrc_pkg::CRC_W;
  localparam int unsigned K_BITS = ly_tbcrc_pkg::POWERS;
  localparam int unsigned STEP_BITS = 3;
  localparam int unsigned STEPS = (K_BITS + STEP_BITS - 1) / STEP_BITS;
  localparam int unsigned ENTRY_W = C_W + CRC_W;
  localparam int unsigned CRC16_DEGREE = 16;
  localparam logic [CRC_W-1:0] FIELD = CRC_W'((64'd1 << DEGREE) - 1);
  localparam logic [CRC_W-1:0] CRC16_FIELD = CRC_W'((64'd1 << CRC16_DEGREE) - 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [C_W-1:0] c;
    logic [K_BITS-1:0] k;
    logic [CRC_W-1:0] term;
  } term_t;

  typedef struct packed {
    logic [C_W-1:0]   count;
    logic [CRC_W-1:0] acc;
  } entry_t;

  // LSE-first polynomial-basis multiplier, a * b mod g(x) for a and b below degree
  function automatic logic [CRC_W-1:0] gf_multiply(input logic [CRC_W-1:0] a, input logic [CRC_W-1:0] b, input logic [CRC_W-1:0] poly,
                                                   input int unsigned degree);
    logic [CRC_W-1:0] field;
    logic [CRC_W-1:0] top;
    logic [CRC_W-1:0] shifted;
    logic [CRC_W-1:0] product;
    field = CRC_W'((64'd1 << degree) - 1);
    top = CRC_W'(64'd1 << (degree - 1));
    shifted = a & field;
    product = '0;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      if (i < degree) begin
        if (b[i]) product ^= shifted;
        shifted = ((shifted << 1) & field) ^ (((shifted & top) != '0) ? poly : '0);
      end
    end
    return product;
  endfunction

  logic ready_q;
  logic accept;

  logic in_valid_q;
  logic [TAG_W-1:0] in_tag_q;
  logic [C_W-1:0] in_cb_q;
  logic [C_W-1:0] in_c_q;
  logic [K_W-1:0] in_payload_q;
  logic [CRC_W-1:0] in_crc_q;

  logic dist_valid_q;
  logic [TAG_W-1:0] dist_tag_q;
  logic [C_W-1:0] dist_c_q;
  logic [C_W-1:0] distance_q;
  logic [K_W-1:0] dist_payload_q;
  logic [CRC_W-1:0] dist_crc_q;

  logic step_valid_q[STEPS+1];
  term_t step_q[STEPS+1];
  term_t step_d[STEPS];

  logic [JOBS-1:0] filled_q;
  logic [ENTRY_W-1:0] ram_rd_data;
  logic [TAG_W-1:0] last_tag;
  logic [C_W-1:0] last_c;
  logic [CRC_W-1:0] last_term;
  logic last_freed;
  entry_t stored;
  entry_t folded;
  logic fold;

  logic forward_valid_q;
  logic [TAG_W-1:0] forward_tag_q;
  entry_t forward_q;

  logic verdict_valid_q;
  logic [TAG_W-1:0] verdict_tag_q;
  logic verdict_ok_q;

  // Input
  // Every port is held quiet while reset is asserted, including its first cycle.
  assign pcrc.ready = ready_q && rst_n;
  assign accept = pcrc.valid && pcrc.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_tag_q <= pcrc.tag;
      in_cb_q <= pcrc.cb;
      in_c_q <= pcrc.c;
      in_payload_q <= pcrc.payload_bits;
      in_crc_q <= pcrc.crc & (pcrc.tbcrc24 ? FIELD : CRC16_FIELD);
    end
  end

  // Code blocks after this one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dist_valid_q <= 1'b0;
    end else begin
      dist_valid_q <= in_valid_q && !(tag_free.valid && tag_free.tag == in_tag_q);
    end
  end

  always_ff @(posedge clk) begin
    dist_tag_q <= in_tag_q;
    dist_c_q <= in_c_q;
    distance_q <= in_c_q - in_cb_q - 1'b1;
    dist_payload_q <= in_payload_q;
    dist_crc_q <= in_crc_q;
  end

  // Exponent k
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q[0] <= 1'b0;
    end else begin
      step_valid_q[0] <= dist_valid_q && !(tag_free.valid && tag_free.tag == dist_tag_q);
    end
  end

  always_ff @(posedge clk) begin
    step_q[0].tag <= dist_tag_q;
    step_q[0].c <= dist_c_q;
    step_q[0].k <= K_BITS'(distance_q) * K_BITS'(dist_payload_q);
    step_q[0].term <= dist_crc_q;
  end

  // Square-and-multiply steps
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    logic [CRC_W-1:0] chain[STEP_BITS+1];

    assign chain[0] = step_q[s].term;

    for (genvar b = 0; b < STEP_BITS; b++) begin : g_bit
      localparam int unsigned J = s * STEP_BITS + b;
      if (J < K_BITS) begin : g_used
        assign chain[b+1] = step_q[s].k[J] ? gf_multiply(POWERS[J], chain[b], POLY, DEGREE) : chain[b];
      end else begin : g_spare
        assign chain[b+1] = chain[b];
      end
    end

    always_comb begin
      step_d[s] = step_q[s];
      step_d[s].term = chain[STEP_BITS];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_valid_q[s+1] <= 1'b0;
      end else begin
        step_valid_q[s+1] <= step_valid_q[s] && !(tag_free.valid && tag_free.tag == step_q[s].tag);
      end
    end

    always_ff @(posedge clk) begin
      step_q[s+1] <= step_d[s];
    end
  end

  // Accumulators
  // The word is read a cycle ahead of the fold. A fold of the same tag in the cycle before is not yet
  // in the read data, so it is forwarded.
  ly_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(JOBS),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0)
  ) u_acc_ram (
      .clk(clk),
      .rd_en(step_valid_q[STEPS-1]),
      .rd_addr(step_q[STEPS-1].tag),
      .rd_data(ram_rd_data),
      .wr_en(fold),
      .wr_addr(last_tag),
      .wr_data(folded)
  );

  assign last_tag = step_q[STEPS].tag;
  assign last_c = step_q[STEPS].c;
  assign last_term = step_q[STEPS].term;
  assign last_freed = tag_free.valid && tag_free.tag == last_tag;
  assign fold = step_valid_q[STEPS] && !last_freed;

  always_comb begin
    if (forward_valid_q && forward_tag_q == last_tag) stored = forward_q;
    else if (filled_q[last_tag]) stored = entry_t'(ram_rd_data);
    else stored = '0;
    folded.count = stored.count + 1'b1;
    folded.acc   = stored.acc ^ last_term;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
      forward_valid_q <= 1'b0;
    end else begin
      if (fold) filled_q[last_tag] <= 1'b1;
      if (tag_free.valid) filled_q[tag_free.tag] <= 1'b0;
      forward_valid_q <= fold;
    end
  end

  always_ff @(posedge clk) begin
    forward_tag_q <= last_tag;
    forward_q <= folded;
  end

  // Verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= fold && folded.count == last_c;
    end
  end

  always_ff @(posedge clk) begin
    verdict_tag_q <= last_tag;
    verdict_ok_q  <= folded.acc == '0;
  end

  assign verdict.valid = verdict_valid_q && rst_n;
  assign verdict.tag = verdict_tag_q;
  assign verdict.ok = verdict_ok_q;

endmodule
