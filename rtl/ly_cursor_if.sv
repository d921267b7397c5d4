// Walk cursor of one UCI code block and the staging buffer that holds it
interface ly_cursor_if;
  import ly_pkg::*;
  import ly_uci_pkg::*;

  logic valid;
  logic [BUF_W-1:0] buffer;
  uci_cursor_t cursor;

  modport src(output valid, output buffer, output cursor);
  modport dst(input valid, input buffer, input cursor);
endinterface
