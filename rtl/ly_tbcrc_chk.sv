// Assertions for ly_tbcrc, bound to every instance
module ly_tbcrc_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pcrc_valid,
    input logic pcrc_ready,
    input logic [TAG_W-1:0] pcrc_tag,
    input logic [C_W-1:0] pcrc_cb,
    input logic [C_W-1:0] pcrc_c,
    input logic [K_W-1:0] pcrc_payload_bits,
    input logic pcrc_tbcrc24,
    input logic [23:0] pcrc_crc,
    input logic free_valid,
    input logic [TAG_W-1:0] free_tag,
    input logic verdict_valid,
    input logic [TAG_W-1:0] verdict_tag
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned PAYLOAD_MAX = BG1_INFO_COLS * ZC_MAX;
  localparam int unsigned COUNT_W = C_W + 1;

  // The pipeline from an accepted partial to its verdict
  localparam int unsigned LATENCY_MAX = 12;
  localparam int unsigned AGE_W = $clog2(LATENCY_MAX + 2);

  logic accept;
  logic [C_MAX-1:0] seen_q[JOBS];
  logic [COUNT_W-1:0] count_q[JOBS];
  logic [C_W-1:0] job_c_q[JOBS];
  logic job_wide_q[JOBS];
  logic [JOBS-1:0] given_q;
  logic [JOBS-1:0] due_q;
  logic [AGE_W-1:0] age_q[JOBS];

  assign accept = pcrc_valid && pcrc_ready;

  // Partials and verdicts seen per tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_q <= '0;
      due_q   <= '0;
      for (int unsigned t = 0; t < JOBS; t++) begin
        seen_q[t]  <= '0;
        count_q[t] <= '0;
        age_q[t]   <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < JOBS; t++) begin
        if (due_q[t] && age_q[t] <= AGE_W'(LATENCY_MAX)) age_q[t] <= age_q[t] + 1'b1;
      end
      if (accept) begin
        seen_q[pcrc_tag][pcrc_cb] <= 1'b1;
        count_q[pcrc_tag] <= count_q[pcrc_tag] + 1'b1;
        job_c_q[pcrc_tag] <= pcrc_c;
        job_wide_q[pcrc_tag] <= pcrc_tbcrc24;
        if (count_q[pcrc_tag] + 1'b1 == COUNT_W'(pcrc_c)) begin
          due_q[pcrc_tag] <= 1'b1;
          age_q[pcrc_tag] <= '0;
        end
      end
      if (verdict_valid) begin
        given_q[verdict_tag] <= 1'b1;
        due_q[verdict_tag]   <= 1'b0;
      end
      if (free_valid) begin
        seen_q[free_tag]  <= '0;
        count_q[free_tag] <= '0;
        given_q[free_tag] <= 1'b0;
        due_q[free_tag]   <= 1'b0;
      end
    end
  end

  // Handshake
  pcrc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) pcrc_valid && !pcrc_ready |=> pcrc_valid && $stable(
      {pcrc_tag, pcrc_cb, pcrc_c, pcrc_payload_bits, pcrc_tbcrc24, pcrc_crc}
  ));
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pcrc_ready && !verdict_valid);

  // Legal partials
  partial_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> pcrc_c != '0 && pcrc_c <= C_W'(C_MAX) && pcrc_cb < pcrc_c && pcrc_payload_bits <= K_W'(PAYLOAD_MAX));
  partial_crc16_single :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !pcrc_tbcrc24 |-> pcrc_c == C_W'(1'b1));
  partial_same_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && count_q[pcrc_tag] != '0 |-> pcrc_c == job_c_q[pcrc_tag] && pcrc_tbcrc24 == job_wide_q[pcrc_tag]);
  partial_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !seen_q[pcrc_tag][pcrc_cb]);
  partial_before_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !given_q[pcrc_tag] && !due_q[pcrc_tag]);
  free_not_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) accept && free_valid |-> pcrc_tag != free_tag);

  // Verdicts
  verdict_after_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_valid |-> count_q[verdict_tag] == COUNT_W'(job_c_q[verdict_tag]) && due_q[verdict_tag]);
  verdict_once :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !given_q[verdict_tag]);

  for (genvar t = 0; t < JOBS; t++) begin : g_tag
    verdict_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) due_q[t] |-> age_q[t] <= AGE_W'(LATENCY_MAX));
  end

endmodule

bind ly_tbcrc ly_tbcrc_chk u_ly_tbcrc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pcrc_valid(pcrc.valid),
    .pcrc_ready(pcrc.ready),
    .pcrc_tag(pcrc.tag),
    .pcrc_cb(pcrc.cb),
    .pcrc_c(pcrc.c),
    .pcrc_payload_bits(pcrc.payload_bits),
    .pcrc_tbcrc24(pcrc.tbcrc24),
    .pcrc_crc(pcrc.crc),
    .free_valid(tag_free.valid),
    .free_tag(tag_free.tag),
    .verdict_valid(verdict.valid),
    .verdict_tag(verdict.tag)
);
