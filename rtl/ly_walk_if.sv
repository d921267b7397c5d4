// UCI code blocks from the LLR fetch to the walker, and the walker's reads
// back. A request is made in dispatch order for every block with cb.uci set,
// and withdrawn when a deadline stop comes before it is taken; the cursor is
// the block's start cursor when cb.reload is set. The fetch
// commands of a block come in grid order, each up to BURST_MAX beats inside
// one 4 KB page, counted from the beat that holds the grid's first byte, and
// the block's last command has fetch_last set.
interface ly_walk_if;
  import ly_pkg::*;
  import ly_uci_pkg::*;

  logic req_valid;
  logic req_ready;
  cb_t req_cb;
  logic [BUF_W-1:0] req_buffer;
  uci_cursor_t req_cursor;

  logic fetch_valid;
  logic fetch_ready;
  logic [ly_uci_pkg::BEAT_W-1:0] fetch_beat;
  logic [$clog2(BURST_MAX+1)-1:0] fetch_beats;
  logic fetch_last;

  modport load(
      output req_valid,
      output req_cb,
      output req_buffer,
      output req_cursor,
      input req_ready,
      input fetch_valid,
      input fetch_beat,
      input fetch_beats,
      input fetch_last,
      output fetch_ready
  );
  modport walk(
      input req_valid,
      input req_cb,
      input req_buffer,
      input req_cursor,
      output req_ready,
      output fetch_valid,
      output fetch_beat,
      output fetch_beats,
      output fetch_last,
      input fetch_ready
  );
endinterface
