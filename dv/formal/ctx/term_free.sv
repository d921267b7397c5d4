// Stands in for the unload in the two-slice proof, with free outputs as the engine's stand-in has
module ly_term
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ly_core_synd_if.term synd,
    ly_core_unload_if.term unload,
    ly_result_if.src result,
    ly_hd_if.src hd,
    ly_pcrc_if.src pcrc
);
endmodule
