// Stands in for the engine in the two-slice proof. It drives nothing, and the proof's script turns every
// undriven net into a free value in each cycle, so the bank requests and done reports are the solver's choice.
module ly_ldpc
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ly_core_bank_if.engine bank,
    ly_core_synd_if.engine synd,
    ly_slice_ctl_if.engine ctl,
    output logic ev_busy,
    output logic ev_issue,
    output logic ev_multi,
    output logic ev_multi_issue
);
endmodule
