// Proof harness: ly_tbcrc's combine equals a serial CRC over the concatenated code blocks
module tbcrc_formal
  import ly_pkg::*;
#(
    parameter  int unsigned BLOCKS = 3,
    parameter  int unsigned BITS   = 4,
    localparam int unsigned PICK_W = $clog2(BLOCKS)
) (
    input logic clk,

    // Free order, gaps and releases of other tags, new in every cycle
    input logic offer,
    input logic [PICK_W-1:0] pick,
    input logic free_valid,
    input logic [TAG_W-1:0] free_tag
);

  localparam int unsigned DEGREE = ly_tbcrc_formal_pkg::CRC5_DEGREE;
  localparam logic [DEGREE-1:0] POLY = DEGREE'(ly_tbcrc_formal_pkg::CRC5_POLY);

  // Free job: C code blocks of P bits each, any data, any tag. These registers have no initial value and
  // hold it, so the solver picks them once.
  logic [BLOCKS*BITS-1:0] data;
  logic [PICK_W:0] blocks;
  logic [$clog2(BITS):0] payload;
  logic [TAG_W-1:0] tag;

  // Added to the last block's partial, so that ok holds only if the combine equals the serial CRC exactly
  logic [DEGREE-1:0] offset;

  always_ff @(posedge clk) begin
    data <= data;
    blocks <= blocks;
    payload <= payload;
    tag <= tag;
    offset <= offset;
  end

  logic rst_n;
  logic [3:0] cycle = '0;
  logic [BLOCKS-1:0] sent = '0;
  logic [1:0] verdicts = '0;

  ly_pcrc_if pcrc ();
  ly_tag_if tag_free ();
  ly_verdict_if verdict ();

  ly_tbcrc #(
      .DEGREE(DEGREE),
      .POLY  (ly_tbcrc_formal_pkg::CRC5_POLY),
      .POWERS(ly_tbcrc_formal_pkg::CRC5_POWERS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .pcrc(pcrc),
      .tag_free(tag_free),
      .verdict(verdict)
  );

  // Plain bit-serial CRC, zero start, first bit first
  function automatic logic [DEGREE-1:0] crc_step(input logic [DEGREE-1:0] state, input logic bit_in);
    return (state[DEGREE-1] ^ bit_in) ? ((state << 1) ^ POLY) : (state << 1);
  endfunction

  logic [DEGREE-1:0] partial[BLOCKS];
  logic [DEGREE-1:0] serial;

  always_comb begin
    serial = '0;
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      partial[b] = '0;
      for (int unsigned i = 0; i < BITS; i++) begin
        if (i < payload) begin
          partial[b] = crc_step(partial[b], data[b*BITS+i]);
          if (b < blocks) serial = crc_step(serial, data[b*BITS+i]);
        end
      end
    end
  end

  // Reset in the first cycle only
  assign rst_n = cycle != '0;

  always_ff @(posedge clk) begin
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  always_comb begin
    pcrc.valid = rst_n && offer && PICK_W'(pick) < blocks && !sent[pick];
    pcrc.tag = tag;
    pcrc.cb = C_W'(pick);
    pcrc.c = C_W'(blocks);
    pcrc.payload_bits = K_W'(payload);
    pcrc.tbcrc24 = 1'b1;
    pcrc.crc = 24'(partial[pick] ^ ((PICK_W'(pick) == blocks - 1'b1) ? offset : '0));
    tag_free.valid = rst_n && free_valid;
    tag_free.tag = free_tag;
    tag_free.ue = '0;
  end

  always_ff @(posedge clk) begin
    if (pcrc.valid && pcrc.ready) sent[pick] <= 1'b1;
    if (verdict.valid && verdicts != '1) verdicts <= verdicts + 1'b1;
  end

  always_comb begin
    assume (blocks != '0 && blocks <= BLOCKS);
    assume (payload != '0 && payload <= BITS);
    assume (!(free_valid && free_tag == tag));
  end

  always @(posedge clk) begin
    if (rst_n && verdict.valid) begin
      assert (verdict.tag == tag);
      assert ((sent & ((BLOCKS'(1) << blocks) - 1'b1)) == ((BLOCKS'(1) << blocks) - 1'b1));
      assert (verdict.ok == (serial == offset));
      // The ok bit alone can't tell a combine that is off by a constant factor, so we check the folded value too.
      assert (u_dut.forward_q.acc == 24'(serial ^ offset));
    end
    assert (verdicts <= 2'd1);
    cover (verdict.valid && blocks == BLOCKS && payload == BITS);
  end

endmodule
