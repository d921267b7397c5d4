// Next-layer tables and stall prediction of the engine's pick. For each context
// we look up the row bounds and the column gaps of its next layer against the
// three layers before it, from tables built at elaboration. From the write-back's
// fixed timing we then keep a registered flag per context that tells whether its
// next layer would stall in stage D if it were picked.
module ly_ldpc_stall
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
  import ly_bg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [CTX_W-1:0] start_ctx,
    input logic bg2[CONTEXTS],
    input logic [ROW_W-1:0] layers[CONTEXTS],
    input logic [ROW_W-1:0] layer[CONTEXTS],
    input logic advance,
    input logic issue,
    // verilator lint_off UNUSEDSIGNAL
    input edge_tag_t d_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic [INFLIGHT_W-1:0] inflight_wb[CONTEXTS],
    input logic wb_layer_done,
    input logic [CTX_W-1:0] wb_layer_ctx,
    input logic started_valid,
    input logic [CTX_W-1:0] started_ctx,
    input logic [ROW_W-1:0] started_layer,
    input logic started_readonly,
    input logic [LAYER_COST_W-1:0] started_edges,
    input logic [LAYER_COST_W-1:0] started_cost,
    output logic [BG_EDGE_W-1:0] row_start[CONTEXTS],
    output logic [BG_EDGE_W-1:0] row_end[CONTEXTS],
    output logic row_single[CONTEXTS],
    output logic independent[CONTEXTS],
    output logic [CONTEXTS-1:0] waits
);

  // Row tables indexed by every value of a layer index. Rows past the graph's
  // last are empty and share no column.
  localparam int unsigned LAYER_SLOTS = 1 << ROW_W;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned BG1_LAYERS = $size(BG1_ROW_START) - 1;
  localparam int unsigned BG2_LAYERS = $size(BG2_ROW_START) - 1;

  typedef logic [LAYER_SLOTS-1:0][BG_EDGE_W-1:0] row_table_t;
  typedef logic [LAYER_SLOTS-1:0][GAP_W:0] gap_table_t;

  function automatic int unsigned graph_layers(input bit graph);
    return graph ? BG2_LAYERS : BG1_LAYERS;
  endfunction

  function automatic int unsigned row_bound(input bit graph, input int unsigned row);
    logic [ROW_W-1:0] index;
    index = ROW_W'((row > graph_layers(graph)) ? graph_layers(graph) : row);
    return graph ? int'(BG2_ROW_START[index]) : int'(BG1_ROW_START[index]);
  endfunction

  function automatic int unsigned edge_column(input bit graph, input logic [BG_EDGE_W-1:0] index);
    return graph ? int'(BG2_COL[$clog2(BG2_EDGES)'(index)]) : int'(BG1_COL[index]);
  endfunction

  function automatic row_table_t row_table(input bit graph, input int unsigned offset);
    row_table_t rows;
    for (int row = 0; row < LAYER_SLOTS; row++) rows[row] = BG_EDGE_W'(row_bound(graph, row + offset));
    return rows;
  endfunction

  // Column gap of a row read after an earlier one. The row reads a column as its
  // edge k, and the earlier row writes it as its edge j of n. The gap is the
  // least k + (n - 1 - j) over the columns they share, and the top bit tells
  // whether they share any.
  function automatic logic [GAP_W:0] row_gap(input bit graph, input int unsigned row, input int unsigned earlier);
    int row_start_edge;
    int row_end_edge;
    int earlier_start;
    int earlier_end;
    int least;
    logic shared;
    row_start_edge = int'(row_bound(graph, row));
    row_end_edge = int'(row_bound(graph, row + 1));
    earlier_start = int'(row_bound(graph, earlier));
    earlier_end = int'(row_bound(graph, earlier + 1));
    least = (1 << GAP_W) - 1;
    shared = 1'b0;
    for (int k = row_start_edge; k < row_end_edge; k++) begin
      for (int j = earlier_start; j < earlier_end; j++) begin
        if (edge_column(graph, BG_EDGE_W'(k)) == edge_column(graph, BG_EDGE_W'(j))) begin
          shared = 1'b1;
          if (k - row_start_edge + earlier_end - 1 - j < least) least = k - row_start_edge + earlier_end - 1 - j;
        end
      end
    end
    return {shared, GAP_W'(least)};
  endfunction

  // Row r after row r - 1, r - 2 or r - 3, and rows 0, 1 and 2 after row r
  function automatic gap_table_t gap_table(input bit graph, input int unsigned kind);
    gap_table_t gaps;
    for (int row = 0; row < LAYER_SLOTS; row++) begin
      gaps[row] = '0;
      if (row < int'(graph_layers(graph))) begin
        case (kind)
          0: if (row >= 1) gaps[row] = row_gap(graph, row, row - 1);
          1: if (row >= 2) gaps[row] = row_gap(graph, row, row - 2);
          2: if (row >= 3) gaps[row] = row_gap(graph, row, row - 3);
          3: gaps[row] = row_gap(graph, 0, row);
          4: gaps[row] = row_gap(graph, 1, row);
          default: gaps[row] = row_gap(graph, 2, row);
        endcase
      end
    end
    return gaps;
  endfunction

  localparam row_table_t ROW_FIRST[2] = '{row_table(1'b0, 0), row_table(1'b1, 0)};
  localparam row_table_t ROW_END[2] = '{row_table(1'b0, 1), row_table(1'b1, 1)};
  localparam gap_table_t GAP_BEFORE[2] = '{gap_table(1'b0, 0), gap_table(1'b1, 0)};
  localparam gap_table_t GAP_TWO_BEFORE[2] = '{gap_table(1'b0, 1), gap_table(1'b1, 1)};
  localparam gap_table_t GAP_THREE_BEFORE[2] = '{gap_table(1'b0, 2), gap_table(1'b1, 2)};
  localparam gap_table_t GAP_FIRST[2] = '{gap_table(1'b0, 3), gap_table(1'b1, 3)};
  localparam gap_table_t GAP_SECOND[2] = '{gap_table(1'b0, 4), gap_table(1'b1, 4)};
  localparam gap_table_t GAP_THIRD[2] = '{gap_table(1'b0, 5), gap_table(1'b1, 5)};

  logic [GAP_W:0] gap[CONTEXTS];
  logic [GAP_W:0] gap2[CONTEXTS];
  logic [GAP_W:0] gap3[CONTEXTS];

  // Row bounds, column gaps and the independent flag of each context's next
  // layer, one cycle behind the layer index. A context is never picked twice
  // within three cycles, and a started context waits a cycle before its first
  // pick. Layer 0 follows the last layer of the iteration before, layer 1 has
  // that one two back and layer 2 three back.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [ROW_W-1:0] last;
      logic graph;
      last  = layers[c] - 1'b1;
      graph = bg2[c];
      row_start[c] <= ROW_FIRST[graph][layer[c]];
      row_end[c]   <= ROW_END[graph][layer[c]];
      row_single[c] <= ROW_FIRST[graph][layer[c]] + 1'b1 == ROW_END[graph][layer[c]];
      if (layer[c] == '0) begin
        gap[c]  <= GAP_FIRST[graph][last];
        gap2[c] <= GAP_FIRST[graph][last-1'b1];
        independent[c] <= !GAP_FIRST[graph][last][GAP_W];
      end else if (layer[c] == ROW_W'(1)) begin
        gap[c]  <= GAP_BEFORE[graph][1];
        gap2[c] <= GAP_SECOND[graph][last];
        independent[c] <= !GAP_BEFORE[graph][1][GAP_W];
      end else begin
        gap[c]  <= GAP_BEFORE[graph][layer[c]];
        gap2[c] <= GAP_TWO_BEFORE[graph][layer[c]];
        independent[c] <= !GAP_BEFORE[graph][layer[c]][GAP_W];
      end
      case (layer[c])
        ROW_W'(0): gap3[c] <= GAP_FIRST[graph][last-ROW_W'(2)];
        ROW_W'(1): gap3[c] <= GAP_SECOND[graph][last-ROW_W'(1)];
        ROW_W'(2): gap3[c] <= GAP_THIRD[graph][last];
        default:   gap3[c] <= GAP_THREE_BEFORE[graph][layer[c]];
      endcase
    end
  end

  // A context is ready only with fewer than INFLIGHT_MAX layers in flight, and
  // its write-back layers finish in pick order, so the writes that its next
  // layer can wait for belong to its INFLIGHT_MAX - 1 newest layers. We track
  // three. A read-only layer leaves the count once accumulated, so at the start
  // of the read-only pass the last write-back layers can drop out of the three
  // while still in flight. The flag is then set whenever a context will have
  // more write-back layers in flight than among its tracked ones.
  localparam int unsigned TRACKED_LAYERS = 3;
  if (INFLIGHT_MAX - 1 > TRACKED_LAYERS) begin : g_tracked_check
    $error("the stall prediction tracks fewer layers than can be in flight");
  end

  // Stall prediction. The write-back never stalls, reads its edges in issue
  // order, one a cycle, and may read a pass once its record is stored four
  // cycles after the pass's last edge. The cycle in which it reads any issued
  // edge is therefore known exactly. wb_horizon counts down to the read of the
  // newest issued pass's last edge, and lag counts down to the read of the last
  // edge of a context's newest layer (lag2 and lag3 for the two before). Until
  // that edge issues, lag holds an estimate. The next layer reads its edge k in
  // stage D READ_DELAY + k cycles after its pick, and an edge read by the
  // write-back is written WRITE_DELAY cycles later, so the layer would stall if
  // lag reaches READ_DELAY - WRITE_DELAY plus the column gap of the two rows.
  localparam int unsigned LAG_W = 8;
  localparam int unsigned READ_DELAY = 7;
  localparam int unsigned WRITE_DELAY = 3;
  localparam int unsigned RECORD_DELAY = 4;

  logic [LAG_W-1:0] wb_horizon;
  logic [LAG_W-1:0] lag[CONTEXTS];
  logic [LAG_W-1:0] lag2[CONTEXTS];
  logic [LAG_W-1:0] lag3[CONTEXTS];
  logic [ROW_W-1:0] lag_layer[CONTEXTS];
  logic [ROW_W-1:0] lag2_layer[CONTEXTS];
  logic [ROW_W-1:0] lag3_layer[CONTEXTS];
  logic lag_known[CONTEXTS];
  logic lag2_known[CONTEXTS];
  logic lag3_known[CONTEXTS];
  logic [TRACKED_LAYERS-1:0] writes[CONTEXTS];
  logic pass_end;
  logic [LAG_W-1:0] pass_read;
  logic [LAG_W-1:0] layer_read;
  logic [LAG_W-1:0] horizon_next;
  logic [LAG_W-1:0] lag_next[CONTEXTS];
  logic [LAG_W-1:0] lag2_next[CONTEXTS];
  logic [LAG_W-1:0] lag3_next[CONTEXTS];
  logic [ROW_W-1:0] lag_layer_next[CONTEXTS];
  logic [ROW_W-1:0] lag2_layer_next[CONTEXTS];
  logic [ROW_W-1:0] lag3_layer_next[CONTEXTS];
  logic lag_known_next[CONTEXTS];
  logic lag2_known_next[CONTEXTS];
  logic lag3_known_next[CONTEXTS];
  logic [TRACKED_LAYERS-1:0] writes_next[CONTEXTS];
  logic [CONTEXTS-1:0] waits_next;

  function automatic logic [LAG_W-1:0] count_down(input logic [LAG_W-1:0] value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  function automatic logic [LAG_W-1:0] later(input logic [LAG_W-1:0] first, input logic [LAG_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  function automatic logic would_stall(input logic [LAG_W-1:0] lag_value, input logic [GAP_W:0] gap_value);
    return gap_value[GAP_W] && lag_value >= LAG_W'(READ_DELAY - WRITE_DELAY) + LAG_W'(gap_value[GAP_W-1:0]);
  endfunction

  assign pass_end = issue && !d_tag.readonly && d_tag.edge_last;

  // Counts as they will be next cycle. A started layer is seen two cycles past
  // its pick, so its first edge reaches stage D READ_DELAY - 2 cycles later and
  // the last edge of its last pass after its whole cost. Its estimate leaves out
  // the passes still ahead of it in the front end, and counts down only while
  // the front end advances, because a stall in stage D holds that layer back too.
  always_comb begin
    pass_read = later(wb_horizon, LAG_W'(RECORD_DELAY)) + LAG_W'(d_tag.pos);
    layer_read = later(wb_horizon, LAG_W'(READ_DELAY + RECORD_DELAY - 3) + LAG_W'(started_edges)) + LAG_W'(started_cost) - 1'b1;
    horizon_next = pass_end ? pass_read : count_down(wb_horizon);
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [LAG_W-1:0] newest;
      logic [LAG_W-1:0] older;
      logic [LAG_W-1:0] oldest;
      logic [ROW_W-1:0] newest_layer;
      logic [ROW_W-1:0] older_layer;
      logic [ROW_W-1:0] oldest_layer;
      logic newest_known;
      logic older_known;
      logic oldest_known;
      logic [TRACKED_LAYERS-1:0] writers;
      logic untracked;
      newest = (lag_known[c] || advance) ? count_down(lag[c]) : lag[c];
      older = (lag2_known[c] || advance) ? count_down(lag2[c]) : lag2[c];
      oldest = (lag3_known[c] || advance) ? count_down(lag3[c]) : lag3[c];
      newest_layer = lag_layer[c];
      older_layer = lag2_layer[c];
      oldest_layer = lag3_layer[c];
      newest_known = lag_known[c];
      older_known = lag2_known[c];
      oldest_known = lag3_known[c];
      writers = writes[c];
      if (pass_end && d_tag.pass_last && d_tag.ctx == CTX_W'(c)) begin
        if (d_tag.layer == newest_layer) begin
          newest = pass_read;
          newest_known = 1'b1;
        end else if (d_tag.layer == older_layer) begin
          older = pass_read;
          older_known = 1'b1;
        end else if (d_tag.layer == oldest_layer) begin
          oldest = pass_read;
          oldest_known = 1'b1;
        end
      end
      if (started_valid && started_ctx == CTX_W'(c)) begin
        oldest = older;
        oldest_layer = older_layer;
        oldest_known = older_known;
        older = newest;
        older_layer = newest_layer;
        older_known = newest_known;
        writers = {writers[TRACKED_LAYERS-2:0], !started_readonly};
        newest = started_readonly ? '0 : layer_read;
        newest_layer = started_layer;
        newest_known = started_readonly;
      end
      if (start && start_ctx == CTX_W'(c)) begin
        newest = '0;
        older = '0;
        oldest = '0;
        newest_layer = '1;
        older_layer = '1;
        oldest_layer = '1;
        newest_known = 1'b1;
        older_known = 1'b1;
        oldest_known = 1'b1;
        writers = '0;
      end
      untracked = INFLIGHT_W'($countones(writers)) < inflight_wb[c] - INFLIGHT_W'(wb_layer_done && wb_layer_ctx == CTX_W'(c));
      lag_next[c] = newest;
      lag2_next[c] = older;
      lag3_next[c] = oldest;
      lag_layer_next[c] = newest_layer;
      lag2_layer_next[c] = older_layer;
      lag3_layer_next[c] = oldest_layer;
      lag_known_next[c] = newest_known;
      lag2_known_next[c] = older_known;
      lag3_known_next[c] = oldest_known;
      writes_next[c] = writers;
      waits_next[c] = would_stall(newest, gap[c]) || would_stall(older, gap2[c]) || would_stall(oldest, gap3[c]) || untracked;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_horizon <= '0;
      waits <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        lag[c] <= '0;
        lag2[c] <= '0;
        lag3[c] <= '0;
        writes[c] <= '0;
      end
    end else begin
      wb_horizon <= horizon_next;
      waits <= waits_next;
      for (int c = 0; c < CONTEXTS; c++) begin
        lag[c] <= lag_next[c];
        lag2[c] <= lag2_next[c];
        lag3[c] <= lag3_next[c];
        writes[c] <= writes_next[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      lag_layer[c] <= lag_layer_next[c];
      lag2_layer[c] <= lag2_layer_next[c];
      lag3_layer[c] <= lag3_layer_next[c];
      lag_known[c] <= lag_known_next[c];
      lag2_known[c] <= lag2_known_next[c];
      lag3_known[c] <= lag3_known_next[c];
    end
  end

endmodule
