# gatesyn: the handshake outputs that rst_n holds low, and the check that synthesis times rst_n to each

set reset_handshake_outputs [dict create \
  ly_reg {s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid} \
  ly_mem {m_axi_awvalid m_axi_wvalid m_axi_bready m_axi_arvalid m_axi_rready}]
dict set reset_handshake_outputs ly_top [concat {*}[dict values $reset_handshake_outputs]]

# Outputs of this top that are missing or have no timed path from rst_n. A
# false path on rst_n that reaches them, as the SDCs once had, leaves them here.
proc untimed_reset_outputs {top report_file} {
  if {![dict exists $::reset_handshake_outputs $top]} {
    return {}
  }
  set untimed {}
  foreach name [dict get $::reset_handshake_outputs $top] {
    if {[llength [get_ports -quiet $name]] == 0} {
      lappend untimed "$name (no such port)"
      continue
    }
    report_checks -from [get_ports rst_n] -to [get_ports $name] -format end > $report_file
    set channel [open $report_file]
    set text [read $channel]
    close $channel
    if {![regexp "Endpoint [string map {. \\.} $name], slack -?\[0-9.\]+, from rst_n" $text]} {
      lappend untimed $name
    }
  }
  return $untimed
}
