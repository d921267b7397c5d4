// One engine slice: a decoder, its context banks and its unload. The loader's
// column writes and end-of-load marker pass one register stage at the slice
// input, and we keep only those whose global context index names one of our
// banks. Because the marker rides the same stage as the columns, a bank goes to
// its engine only after its last column is in the RAM.
module ly_slice
  import ly_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic clk,
    input logic rst_n,
    ly_load_if.dst load,

    // This slice's entries of the global context control
    input logic ctx_abort[CONTEXTS],
    input logic ctx_evict[CONTEXTS],
    input logic ctx_hold[CONTEXTS],
    output logic ctx_resident[CONTEXTS],
    output logic release_valid,
    output logic [GCTX_W-1:0] release_ctx,
    output logic release_evicted,
    output logic layer_valid,
    output logic [GCTX_W-1:0] layer_ctx,
    output logic [LAYER_COST_W-1:0] layer_cost,

    // Utilization events
    output logic ev_busy,
    output logic ev_issue,
    output logic ev_multi,
    output logic ev_multi_issue,

    // Unload
    ly_result_if.src result,
    ly_hd_if.src hd,
    ly_pcrc_if.src pcrc
);

  // CONTEXTS is a power of two, so the global index holds the slice above the bank
  localparam int unsigned BANK_BITS = $clog2(CONTEXTS);
  localparam logic [GCTX_W-1:0] FIRST_CTX = GCTX_W'(SLICE * CONTEXTS);
  localparam logic [GCTX_W-1:0] BANK_MASK = GCTX_W'(CONTEXTS - 1);

  ly_load_if bank_load ();
  ly_slice_ctl_if ctl ();
  ly_core_bank_if core_bank ();
  ly_core_synd_if core_synd ();
  ly_core_unload_if core_unload ();

  // Load input stage
  logic load_ours;
  logic [CTX_W-1:0] load_bank;

  if (GCTX_W > BANK_BITS) begin : g_slice_field
    assign load_ours = load.ctx[GCTX_W-1:BANK_BITS] == (GCTX_W - BANK_BITS)'(SLICE);
  end else begin : g_one_slice
    assign load_ours = 1'b1;
  end
  assign load_bank = CTX_W'(load.ctx & BANK_MASK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_load.we   <= 1'b0;
      bank_load.done <= 1'b0;
    end else begin
      bank_load.we   <= load.we && load_ours;
      bank_load.done <= load.done && load_ours;
    end
  end

  // The column word is 3,072 bits in the large build, so it has no reset and
  // loads only on our own writes.
  always_ff @(posedge clk) begin
    if ((load.we || load.done) && load_ours) bank_load.ctx <= GCTX_W'(load_bank);
    if (load.we && load_ours) begin
      bank_load.addr <= load.addr;
      bank_load.data <= load.data;
    end
    if (load.done && load_ours) begin
      bank_load.cfg <= load.cfg;
      bank_load.cb  <= load.cb;
    end
  end

  // Global to local control
  always_comb begin
    for (int bank = 0; bank < CONTEXTS; bank++) begin
      ctl.abort[bank] = ctx_abort[bank];
      ctl.evict[bank] = ctx_evict[bank];
      ctl.hold[bank] = ctx_hold[bank];
      ctx_resident[bank] = ctl.resident[bank];
    end
  end

  assign release_valid = ctl.release_valid;
  assign release_ctx = FIRST_CTX + GCTX_W'(ctl.release_ctx);
  assign release_evicted = ctl.release_evicted;
  assign layer_valid = ctl.layer_valid;
  assign layer_ctx = FIRST_CTX + GCTX_W'(ctl.layer_ctx);
  assign layer_cost = ctl.layer_cost;

  // Context banks, engine and unload
  ly_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .load(bank_load.dst),
      .ctl(ctl.core),
      .engine(core_bank.banks),
      .unload(core_unload.banks)
  );

  ly_ldpc u_ldpc (
      .clk(clk),
      .rst_n(rst_n),
      .bank(core_bank.engine),
      .synd(core_synd.engine),
      .ctl(ctl.engine),
      .ev_busy(ev_busy),
      .ev_issue(ev_issue),
      .ev_multi(ev_multi),
      .ev_multi_issue(ev_multi_issue)
  );

  ly_term u_term (
      .clk(clk),
      .rst_n(rst_n),
      .synd(core_synd.term),
      .unload(core_unload.term),
      .result(result),
      .hd(hd),
      .pcrc(pcrc)
  );

endmodule
