// Test-plan cover points of the second load phase
module ly_harq_cov
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic loaded_valid,
    input logic loaded_ready,
    input err_e loaded_err
);

  deadline_abort_phase2 :
  cover property (@(posedge clk) disable iff (!rst_n) loaded_valid && loaded_ready && loaded_err == ERR_DEADLINE);
  sb_window_error :
  cover property (@(posedge clk) disable iff (!rst_n) loaded_valid && loaded_ready && loaded_err == ERR_SB_WINDOW);

endmodule

bind ly_harq ly_harq_cov u_ly_harq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .loaded_valid(loaded.valid),
    .loaded_ready(loaded.ready),
    .loaded_err(loaded.err)
);
