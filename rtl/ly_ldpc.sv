// Layered offset min-sum engine. At every layer boundary it picks the next resident
// context round-robin and issues that layer, all passes back to back, one circulant
// per cycle. A scoreboard per context holds back any read of an APP word whose
// write-back is still in the pipeline, and a context issues nothing while one of
// its layers in flight could complete its early-termination run. From the
// write-back's fixed timing the pick knows whether each context's next layer
// would stall on that scoreboard, so a held context can take a turn that the
// others would spend stalled.
module ly_ldpc
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
  import ly_bg_pkg::*;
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

  // The scoreboard covers every value of an APP address, so that no lookup
  // leaves it. Words from COLS_MAX * FOLD_MAX up are never marked.
  localparam int unsigned SCOREBOARD_DEPTH = 1 << APP_ADDR_W;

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

  // Row r after row r - 1 or r - 2, and rows 0 and 1 after row r
  function automatic gap_table_t gap_table(input bit graph, input int unsigned kind);
    gap_table_t gaps;
    for (int row = 0; row < LAYER_SLOTS; row++) begin
      gaps[row] = '0;
      if (row < int'(graph_layers(graph))) begin
        case (kind)
          0: if (row >= 1) gaps[row] = row_gap(graph, row, row - 1);
          1: if (row >= 2) gaps[row] = row_gap(graph, row, row - 2);
          2: gaps[row] = row_gap(graph, 0, row);
          default: gaps[row] = row_gap(graph, 1, row);
        endcase
      end
    end
    return gaps;
  endfunction

  // Column and shift tables indexed by every value of an edge index. Slots
  // past a graph's last edge read as zero.
  localparam int unsigned EDGE_SLOTS = 1 << BG_EDGE_W;

  typedef logic [EDGE_SLOTS-1:0][COL_W-1:0] col_table_t;
  typedef logic [7:0][EDGE_SLOTS-1:0][ZC_W-1:0] shift_table_t;

  function automatic col_table_t col_table(input bit graph);
    col_table_t cols;
    cols = '0;
    for (int e = 0; e < int'(graph ? BG2_EDGES : BG1_EDGES); e++) cols[e] = COL_W'(edge_column(graph, BG_EDGE_W'(e)));
    return cols;
  endfunction

  function automatic shift_table_t shift_table(input bit graph);
    shift_table_t shifts;
    for (int set = 0; set < 8; set++) begin
      for (int e = 0; e < EDGE_SLOTS; e++) shifts[set][e] = '0;
      if (graph) for (int e = 0; e < BG2_EDGES; e++) shifts[set][e] = BG2_SHIFT[set][e];
      else for (int e = 0; e < BG1_EDGES; e++) shifts[set][e] = BG1_SHIFT[set][e];
    end
    return shifts;
  endfunction

  localparam row_table_t ROW_FIRST[2] = '{row_table(1'b0, 0), row_table(1'b1, 0)};
  localparam row_table_t ROW_END[2] = '{row_table(1'b0, 1), row_table(1'b1, 1)};
  localparam gap_table_t GAP_BEFORE[2] = '{gap_table(1'b0, 0), gap_table(1'b1, 0)};
  localparam gap_table_t GAP_TWO_BEFORE[2] = '{gap_table(1'b0, 1), gap_table(1'b1, 1)};
  localparam gap_table_t GAP_FIRST[2] = '{gap_table(1'b0, 2), gap_table(1'b1, 2)};
  localparam gap_table_t GAP_SECOND[2] = '{gap_table(1'b0, 3), gap_table(1'b1, 3)};
  localparam col_table_t EDGE_COL[2] = '{col_table(1'b0), col_table(1'b1)};
  localparam shift_table_t EDGE_SHIFT[2] = '{shift_table(1'b0), shift_table(1'b1)};

  // Context state
  logic active[CONTEXTS];
  logic bg2[CONTEXTS];
  logic [FOLD_W-1:0] fold[CONTEXTS];
  logic [ZC_W-1:0] lanes_used[CONTEXTS];
  logic [LANES-1:0] lane_mask[CONTEXTS];
  logic [3:0] pow2[CONTEXTS];
  logic [3:0] odd_part[CONTEXTS];
  logic [2:0] set_index[CONTEXTS];
  logic [ROW_W-1:0] layers[CONTEXTS];
  logic [ITER_W-1:0] iter_cap[CONTEXTS];
  logic [ROW_W-1:0] layer[CONTEXTS];
  logic [ITER_W-1:0] iteration[CONTEXTS];
  logic readonly[CONTEXTS];
  logic issued_all[CONTEXTS];
  logic early_seen[CONTEXTS];
  logic [INFLIGHT_W-1:0] inflight_wb[CONTEXTS];
  logic [INFLIGHT_W-1:0] inflight_ro[CONTEXTS];
  logic [BG_EDGE_W-1:0] row_start[CONTEXTS];
  logic [BG_EDGE_W-1:0] row_end[CONTEXTS];
  logic independent[CONTEXTS];
  logic [GAP_W:0] gap[CONTEXTS];
  logic [GAP_W:0] gap2[CONTEXTS];
  logic [SCOREBOARD_DEPTH-1:0] pending[CONTEXTS];
  logic [1:0] settle[CONTEXTS];

  // Start of a context. The lifting-size factors follow the start by one cycle
  // and the lane mask by two, both well ahead of the context's first issue.
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  logic [ZC_W-1:0] start_zc;
  logic [FOLD_W-1:0] start_fold;
  logic [3:0] start_pow2;
  logic [3:0] start_odd;
  logic [ZC_W-1:0] start_lanes;
  logic mask_valid;
  logic [CTX_W-1:0] mask_ctx;
  logic [ZC_W-1:0] mask_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      mask_valid  <= 1'b0;
    end else begin
      start_valid <= bank.start;
      mask_valid  <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank.start) begin
      start_ctx  <= bank.start_ctx;
      start_zc   <= bank.start_cfg.zc;
      start_fold <= bank.start_cfg.fold;
    end
    if (start_valid) begin
      mask_ctx   <= start_ctx;
      mask_lanes <= start_lanes;
    end
  end

  always_comb begin
    start_pow2 = 4'd0;
    for (int j = 0; j < ZC_W; j++) begin
      if ((start_zc & ((ZC_W'(1) << j) - 1'b1)) == '0) start_pow2 = 4'(j);
    end
    start_odd = 4'(start_zc >> start_pow2);
    unique case (start_fold)
      2'd0: start_lanes = start_zc;
      2'd1: start_lanes = start_zc >> 1;
      2'd2: start_lanes = ZC_W'((20'(start_zc) * 20'd683) >> 11);
      default: start_lanes = start_zc >> 2;
    endcase
  end

  // Layer decision
  logic [CONTEXTS-1:0] ready;
  logic [CONTEXTS-1:0] waits;
  logic [CONTEXTS-1:0] eligible;
  logic [CTX_W-1:0] rr_last;
  logic repeated;
  logic pick_again;
  logic pick_valid;
  logic [CTX_W-1:0] pick;
  logic decide;

  // Generator state
  logic gen_busy;
  edge_tag_t gen_tag;
  logic [BG_EDGE_W-1:0] gen_edge;
  logic [BG_EDGE_W-1:0] gen_row_start;
  logic [BG_EDGE_W-1:0] gen_row_end;
  logic [FOLD_W-1:0] gen_fold;
  logic gen_bg2;
  logic gen_emit_last;

  // Front-end stages
  logic advance;
  logic a_valid;
  edge_tag_t a_tag;
  logic [COL_W-1:0] a_col;
  logic [ZC_W-1:0] a_high;
  logic [ZC_W-1:0] a_low;
  logic [3:0] a_pow2;
  logic [3:0] a_odd;
  logic q_valid;
  edge_tag_t q_tag;
  logic [COL_W-1:0] q_col;
  logic [ZC_W-1:0] q_high;
  logic [ZC_W-1:0] q_low;
  logic [3:0] q_pow2;
  logic [3:0] q_odd;
  logic [ZC_W-1:0] q_quotient;
  logic b_valid;
  edge_tag_t b_tag;
  logic [COL_W-1:0] b_col;
  logic [ZC_W-1:0] b_shift;
  logic p_valid;
  edge_tag_t p_tag;
  logic [COL_W-1:0] p_col;
  logic [ZC_W-1:0] p_quotient;
  logic [FOLD_W-1:0] p_remainder;
  logic c_valid;
  edge_tag_t c_tag;
  logic [APP_ADDR_W-1:0] c_addr;
  logic [ZC_W-1:0] c_down;
  logic [ZC_W-1:0] c_up;
  logic d_valid;
  edge_tag_t d_tag;
  logic [APP_ADDR_W-1:0] d_addr;
  // Copy that drives only the APP RAMs' address pins, kept apart from d_addr
  // so that the hazard lookup does not wait for the slow edges of that load
  (* keep *) logic [APP_ADDR_W-1:0] d_ram_addr;
  // One copy per context for the hazard lookup, which decodes every bit
  (* keep *) logic [APP_ADDR_W-1:0] d_lookup_addr[CONTEXTS];
  logic [CONTEXTS-1:0] d_lookup_hit;
  logic [ZC_W-1:0] d_down;
  logic [ZC_W-1:0] d_up;

  // Issue
  logic d_pending;
  logic issue;
  logic [V2C_PTR_W-1:0] v2c_wptr;

  // Returns from the datapath
  logic ro_layer_done;
  logic [CTX_W-1:0] ro_layer_ctx;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the checker, which bounds the write-back buffers' occupancy
  logic wb_edge_read;
  logic wb_pass_read;
  // verilator lint_on UNUSEDSIGNAL
  logic wb_write;
  logic [CTX_W-1:0] wb_write_ctx;
  logic [APP_ADDR_W-1:0] wb_write_addr;
  logic wb_layer_done;
  logic [CTX_W-1:0] wb_layer_ctx;

  // Layer starts, also read by the stall prediction a cycle later
  logic layer_started;
  logic [LAYER_COST_W-1:0] layer_edges;
  logic [LAYER_COST_W-1:0] layer_cost;
  logic started_valid;
  logic [CTX_W-1:0] started_ctx;
  logic [ROW_W-1:0] started_layer;
  logic started_readonly;
  logic [LAYER_COST_W-1:0] started_edges;
  logic [LAYER_COST_W-1:0] started_cost;

  // End of decoding
  logic end_found;
  logic [CTX_W-1:0] end_ctx;
  end_e end_reason;

  // Readiness. The run test keeps a context quiet while a layer in flight could
  // complete its run, so the processed layers match the model exactly. A context
  // whose next layer would stall is picked all the same, unless a held context
  // could go without a stall. Passing its turn on would put two dependent layers
  // of another context back to back, and their gap is the longest of all.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ready[c] = active[c] && settle[c] == '0 && !bank.stop[c] && !issued_all[c] && !early_seen[c]
          && (ROW_W + 1)'(synd.run[c]) + (ROW_W + 1)'(inflight_wb[c]) < (ROW_W + 1)'(layers[c])
          && inflight_wb[c] + inflight_ro[c] < INFLIGHT_W'(INFLIGHT_MAX);
    end
  end

  // Held contexts step aside while a context that is not held is ready, unless
  // every such context would stall in stage D and the held one would not. A
  // context that is not held and would stall lets such a held one go first.
  always_comb begin
    logic free_ready;
    logic free_go;
    logic held_go;
    free_ready = 1'b0;
    free_go = 1'b0;
    held_go = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      free_ready |= ready[c] && !ctl.hold[c];
      free_go |= ready[c] && !ctl.hold[c] && !waits[c];
      held_go |= ready[c] && ctl.hold[c] && !waits[c];
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctl.hold[c]) eligible[c] = ready[c] && (free_ready ? !free_go && !waits[c] : !waits[c] || !held_go);
      else eligible[c] = ready[c] && !(waits[c] && held_go);
    end
  end

  // Round-robin pick. A context whose next layer shares no column with the layer
  // it just took keeps the engine for that layer too, once, because that layer
  // issues at once while the other contexts' next layers may still stall.
  assign pick_again = eligible[rr_last] && independent[rr_last] && !repeated;

  always_comb begin
    pick_valid = pick_again;
    pick = rr_last;
    for (int step = 1; step <= CONTEXTS; step++) begin
      logic [CTX_W:0] sum;
      logic [CTX_W-1:0] candidate;
      sum = {1'b0, rr_last} + (CTX_W + 1)'(step);
      candidate = (sum >= (CTX_W + 1)'(CONTEXTS)) ? CTX_W'(sum - (CTX_W + 1)'(CONTEXTS)) : CTX_W'(sum);
      if (!pick_valid && eligible[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  assign gen_emit_last = gen_busy && gen_edge + 1'b1 == gen_row_end && gen_tag.pass == gen_fold;
  assign decide = advance && pick_valid && (!gen_busy || gen_emit_last);

  // Stall prediction. The write-back never stalls, reads its edges in issue
  // order, one a cycle, and may read a pass once its record is stored four
  // cycles after the pass's last edge. The cycle in which it reads any issued
  // edge is therefore known exactly. wb_horizon counts down to the read of the
  // newest issued pass's last edge, and lag counts down to the read of the last
  // edge of a context's newest layer (lag2 for the layer before that). Until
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
  logic [ROW_W-1:0] lag_layer[CONTEXTS];
  logic [ROW_W-1:0] lag2_layer[CONTEXTS];
  logic lag_known[CONTEXTS];
  logic lag2_known[CONTEXTS];
  logic pass_end;
  logic [LAG_W-1:0] pass_read;
  logic [LAG_W-1:0] layer_read;
  logic [LAG_W-1:0] horizon_next;
  logic [LAG_W-1:0] lag_next[CONTEXTS];
  logic [LAG_W-1:0] lag2_next[CONTEXTS];
  logic [ROW_W-1:0] lag_layer_next[CONTEXTS];
  logic [ROW_W-1:0] lag2_layer_next[CONTEXTS];
  logic lag_known_next[CONTEXTS];
  logic lag2_known_next[CONTEXTS];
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
      logic [ROW_W-1:0] newest_layer;
      logic [ROW_W-1:0] older_layer;
      logic newest_known;
      logic older_known;
      newest = (lag_known[c] || advance) ? count_down(lag[c]) : lag[c];
      older = (lag2_known[c] || advance) ? count_down(lag2[c]) : lag2[c];
      newest_layer = lag_layer[c];
      older_layer = lag2_layer[c];
      newest_known = lag_known[c];
      older_known = lag2_known[c];
      if (pass_end && d_tag.pass_last && d_tag.ctx == CTX_W'(c)) begin
        if (d_tag.layer == newest_layer) begin
          newest = pass_read;
          newest_known = 1'b1;
        end else if (d_tag.layer == older_layer) begin
          older = pass_read;
          older_known = 1'b1;
        end
      end
      if (started_valid && started_ctx == CTX_W'(c)) begin
        older = newest;
        older_layer = newest_layer;
        older_known = newest_known;
        newest = started_readonly ? '0 : layer_read;
        newest_layer = started_layer;
        newest_known = started_readonly;
      end
      if (bank.start && bank.start_ctx == CTX_W'(c)) begin
        newest = '0;
        older = '0;
        newest_layer = '1;
        older_layer = '1;
        newest_known = 1'b1;
        older_known = 1'b1;
      end
      lag_next[c] = newest;
      lag2_next[c] = older;
      lag_layer_next[c] = newest_layer;
      lag2_layer_next[c] = older_layer;
      lag_known_next[c] = newest_known;
      lag2_known_next[c] = older_known;
      waits_next[c] = would_stall(newest, gap[c]) || would_stall(older, gap2[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_horizon <= '0;
      waits <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        lag[c] <= '0;
        lag2[c] <= '0;
      end
    end else begin
      wb_horizon <= horizon_next;
      waits <= waits_next;
      for (int c = 0; c < CONTEXTS; c++) begin
        lag[c] <= lag_next[c];
        lag2[c] <= lag2_next[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      lag_layer[c] <= lag_layer_next[c];
      lag2_layer[c] <= lag2_layer_next[c];
      lag_known[c] <= lag_known_next[c];
      lag2_known[c] <= lag2_known_next[c];
    end
  end

  // Context state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        active[c] <= 1'b0;
        layer[c] <= '0;
        iteration[c] <= '0;
        readonly[c] <= 1'b0;
        issued_all[c] <= 1'b0;
        early_seen[c] <= 1'b0;
        inflight_wb[c] <= '0;
        inflight_ro[c] <= '0;
        pending[c] <= '0;
        settle[c] <= '0;
      end
      rr_last <= '0;
      repeated <= 1'b0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [INFLIGHT_W-1:0] wb_count;
        logic [INFLIGHT_W-1:0] ro_count;
        logic [SCOREBOARD_DEPTH-1:0] marks;
        logic [ITER_W-1:0] current;

        wb_count = inflight_wb[c];
        ro_count = inflight_ro[c];
        marks = pending[c];
        current = (layer[c] == '0) ? iteration[c] + 1'b1 : iteration[c];

        if (decide && pick == CTX_W'(c)) begin
          if (readonly[c]) begin
            ro_count = ro_count + 1'b1;
            if (layer[c] == layers[c] - 1'b1) begin
              issued_all[c] <= 1'b1;
              layer[c] <= '0;
            end else begin
              layer[c] <= layer[c] + 1'b1;
            end
          end else begin
            wb_count = wb_count + 1'b1;
            iteration[c] <= current;
            if (layer[c] == layers[c] - 1'b1) begin
              layer[c] <= '0;
              if (current == iter_cap[c]) readonly[c] <= 1'b1;
            end else begin
              layer[c] <= layer[c] + 1'b1;
            end
          end
        end
        if (ro_layer_done && ro_layer_ctx == CTX_W'(c)) ro_count = ro_count - 1'b1;
        if (wb_layer_done && wb_layer_ctx == CTX_W'(c)) wb_count = wb_count - 1'b1;
        if (issue && !d_tag.readonly && d_tag.ctx == CTX_W'(c)) marks[d_addr] = 1'b1;
        if (wb_write && wb_write_ctx == CTX_W'(c)) marks[wb_write_addr] = 1'b0;
        inflight_wb[c] <= wb_count;
        inflight_ro[c] <= ro_count;
        pending[c] <= marks;

        if (synd.early && synd.early_ctx == CTX_W'(c)) early_seen[c] <= 1'b1;
        if (end_found && end_ctx == CTX_W'(c)) active[c] <= 1'b0;
        if (settle[c] != '0) settle[c] <= settle[c] - 1'b1;

        if (bank.start && bank.start_ctx == CTX_W'(c)) begin
          active[c] <= 1'b1;
          layer[c] <= '0;
          iteration[c] <= '0;
          readonly[c] <= 1'b0;
          issued_all[c] <= 1'b0;
          early_seen[c] <= 1'b0;
          settle[c] <= 2'd1;
        end
      end
      if (decide) begin
        rr_last <= pick;
        repeated <= pick_again;
      end
    end
  end

  // Configuration of a started context
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (bank.start && bank.start_ctx == CTX_W'(c)) begin
        bg2[c] <= bank.start_cfg.bg2;
        fold[c] <= bank.start_cfg.fold;
        layers[c] <= bank.start_cfg.layers;
        iter_cap[c] <= bank.start_cfg.iter_cap;
      end
      if (start_valid && start_ctx == CTX_W'(c)) begin
        lanes_used[c] <= start_lanes;
        pow2[c] <= start_pow2;
        odd_part[c] <= start_odd;
        // Set index from the odd factor a of Zc = a * 2^j, a = 1 standing for set 0
        set_index[c] <= 3'((start_odd - 1'b1) >> 1);
      end
      if (mask_valid && mask_ctx == CTX_W'(c)) begin
        for (int i = 0; i < LANES; i++) lane_mask[c][i] <= ZC_W'(i) < mask_lanes;
      end
    end
  end

  // Row bounds, column gaps and the independent flag of each context's next
  // layer, one cycle behind the layer index. A context is never picked twice
  // within three cycles, and a started context waits a cycle before its first
  // pick. Layer 0 follows the last layer of the iteration before, and layer 1
  // has that one two back.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [ROW_W-1:0] last;
      logic graph;
      last  = layers[c] - 1'b1;
      graph = bg2[c];
      row_start[c] <= ROW_FIRST[graph][layer[c]];
      row_end[c]   <= ROW_END[graph][layer[c]];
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
    end
  end

  // Generator: walks the edges of the current layer, pass by pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_busy <= 1'b0;
    end else if (advance) begin
      if (decide) begin
        gen_busy <= 1'b1;
      end else if (gen_emit_last) begin
        gen_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (decide) begin
        gen_edge <= row_start[pick];
        gen_row_start <= row_start[pick];
        gen_row_end <= row_end[pick];
        gen_fold <= fold[pick];
        gen_bg2 <= bg2[pick];
        gen_tag.ctx <= pick;
        gen_tag.layer <= layer[pick];
        gen_tag.pass <= '0;
        gen_tag.pos <= '0;
        gen_tag.edge_first <= 1'b1;
        gen_tag.edge_last <= 1'b0;
        gen_tag.pass_first <= 1'b1;
        gen_tag.pass_last <= fold[pick] == '0;
        gen_tag.readonly <= readonly[pick];
        gen_tag.first_iter <= !readonly[pick] && (iteration[pick] == '0 || (iteration[pick] == ITER_W'(1) && layer[pick] != '0));
        gen_tag.iter_first <= layer[pick] == '0;
        gen_tag.iter_last <= layer[pick] == layers[pick] - 1'b1;
      end else if (gen_busy) begin
        if (gen_edge + 1'b1 == gen_row_end) begin
          gen_edge <= gen_row_start;
          gen_tag.pass <= gen_tag.pass + 1'b1;
          gen_tag.pos <= '0;
          gen_tag.edge_first <= 1'b1;
          gen_tag.pass_first <= 1'b0;
          gen_tag.pass_last <= gen_tag.pass + 1'b1 == gen_fold;
        end else begin
          gen_edge <= gen_edge + 1'b1;
          gen_tag.pos <= gen_tag.pos + 1'b1;
          gen_tag.edge_first <= 1'b0;
        end
      end
    end
  end

  // The edge in the generator is last of its pass when the next index ends the row
  edge_tag_t gen_out;
  always_comb begin
    gen_out = gen_tag;
    gen_out.edge_last = gen_edge + 1'b1 == gen_row_end;
  end

  // Stage A: base-graph lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (advance) begin
      a_valid <= gen_busy;
    end
  end

  // The lifting-size factors travel with the edge, which keeps the context
  // select out of stage Q's multiply. V is split at bit j here already.
  logic [CTX_W-1:0] gen_ctx;
  logic [ZC_W-1:0] gen_shift_value;
  logic [3:0] gen_pow2;

  always_comb begin
    gen_ctx = ctx_slot(gen_tag.ctx);
    gen_shift_value = EDGE_SHIFT[gen_bg2][set_index[gen_ctx]][gen_edge];
    gen_pow2 = pow2[gen_ctx];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      a_tag  <= gen_out;
      a_pow2 <= gen_pow2;
      a_odd  <= odd_part[gen_ctx];
      a_col  <= EDGE_COL[gen_bg2][gen_edge];
      a_high <= gen_shift_value >> gen_pow2;
      a_low  <= gen_shift_value & ((ZC_W'(1) << gen_pow2) - 1'b1);
    end
  end

  // Stage Q: quotient of V >> j by the odd factor a, through a reciprocal
  localparam logic [14:0] RECIPROCAL[16] = '{
      15'd0,
      15'd16384,
      15'd0,
      15'd5462,
      15'd0,
      15'd3277,
      15'd0,
      15'd2341,
      15'd0,
      15'd1821,
      15'd0,
      15'd1490,
      15'd0,
      15'd1261,
      15'd0,
      15'd1093
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else if (advance) begin
      q_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      q_tag      <= a_tag;
      q_col      <= a_col;
      q_high     <= a_high;
      q_low      <= a_low;
      q_pow2     <= a_pow2;
      q_odd      <= a_odd;
      q_quotient <= ZC_W'((24'(a_high) * 24'(RECIPROCAL[a_odd])) >> 14);
    end
  end

  // Stage B: shift for this lifting size, ((V >> j) mod a) << j plus the low j bits of V
  logic [ZC_W-1:0] q_remainder;
  logic [ZC_W-1:0] q_shift;

  always_comb begin
    q_remainder = q_high - ZC_W'(q_quotient * ZC_W'(q_odd));
    q_shift = (q_remainder << q_pow2) | q_low;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (advance) begin
      b_valid <= q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b_tag   <= q_tag;
      b_col   <= q_col;
      b_shift <= q_shift;
    end
  end

  // Stage P: the shift split into lane rotation and pass offset, shift = F * q + r
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else if (advance) begin
      p_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      logic [ZC_W-1:0] quotient;
      unique case (fold[ctx_slot(b_tag.ctx)])
        2'd0: begin
          p_quotient  <= b_shift;
          p_remainder <= '0;
        end
        2'd1: begin
          p_quotient  <= b_shift >> 1;
          p_remainder <= FOLD_W'(b_shift[0]);
        end
        2'd2: begin
          quotient = ZC_W'((20'(b_shift) * 20'd683) >> 11);
          p_quotient  <= quotient;
          p_remainder <= FOLD_W'(b_shift - ZC_W'(quotient * 2'd3));
        end
        default: begin
          p_quotient  <= b_shift >> 2;
          p_remainder <= b_shift[1:0];
        end
      endcase
      p_tag <= b_tag;
      p_col <= b_col;
    end
  end

  // Stage C: source pass and lane rotation for this pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (advance) begin
      c_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      logic [FOLD_W:0] source;
      logic [ZC_W-1:0] rotate;
      logic [ZC_W-1:0] size;
      logic [FOLD_W:0] passes;

      passes = (FOLD_W + 1)'(fold[ctx_slot(p_tag.ctx)]) + 1'b1;
      size   = lanes_used[ctx_slot(p_tag.ctx)];
      source = (FOLD_W + 1)'(p_tag.pass) + (FOLD_W + 1)'(p_remainder);
      rotate = p_quotient;
      if (source >= passes) begin
        source = source - passes;
        rotate = rotate + 1'b1;
      end
      if (rotate == size) rotate = '0;

      c_tag  <= p_tag;
      c_addr <= APP_ADDR_W'(p_col) * APP_ADDR_W'(FOLD_MAX) + APP_ADDR_W'(source);
      c_down <= rotate;
      c_up   <= size - rotate;
    end
  end

  // Stage D: hazard check and APP read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (advance) begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d_tag  <= c_tag;
      d_addr <= c_addr;
      d_ram_addr <= c_addr;
      for (int c = 0; c < CONTEXTS; c++) d_lookup_addr[c] <= c_addr;
      d_down <= c_down;
      d_up   <= c_up;
    end
  end

  // The write-back buffers need no credit check. The write-back drains a stored
  // pass at one edge a cycle and never stalls, so at most a row's edges plus the
  // four cycles to the record are outstanding (23 of 32 slots, 9 of 16 passes).
  // The checker asserts both bounds and the two facts they rest on.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) d_lookup_hit[c] = pending[c][d_lookup_addr[c]];
  end

  assign d_pending = d_lookup_hit[ctx_slot(d_tag.ctx)];
  assign advance = !(d_valid && d_pending);
  assign issue = d_valid && advance;

  // Write-back address and the inverse rotation, size - t, or zero for t = 0
  wb_edge_t d_edge;
  always_comb begin
    d_edge.ctx = d_tag.ctx;
    d_edge.addr = d_addr;
    d_edge.down = (d_down == '0) ? '0 : d_up;
    d_edge.up = (d_down == '0) ? d_up : d_down;
    d_edge.pos = d_tag.pos;
    d_edge.layer_first = d_tag.pass_first && d_tag.edge_first;
    d_edge.layer_last = d_tag.pass_last && d_tag.edge_last;
  end

  assign bank.app_rd_en   = issue;
  assign bank.app_rd_ctx  = d_tag.ctx;
  assign bank.app_rd_addr = d_ram_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) v2c_wptr <= '0;
    else if (issue && !d_tag.readonly) v2c_wptr <= v2c_wptr + 1'b1;
  end

  // Datapath
  ly_ldpc_cnu u_cnu (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .issue_tag(d_tag),
      .issue_slot(v2c_wptr),
      .issue_edge(d_edge),
      .issue_down(d_down),
      .issue_up(d_up),
      .lane_mask(lane_mask),
      .bank(bank),
      .synd(synd),
      .ro_layer_done(ro_layer_done),
      .ro_layer_ctx(ro_layer_ctx),
      .wb_edge_read(wb_edge_read),
      .wb_pass_read(wb_pass_read),
      .wb_write(wb_write),
      .wb_write_ctx(wb_write_ctx),
      .wb_write_addr(wb_write_addr),
      .wb_layer_done(wb_layer_done),
      .wb_layer_ctx(wb_layer_ctx)
  );

  // End of decoding, one context a cycle. Early termination wins over a stop
  // request, and a finished read-only pass wins over a stop that came too late.
  always_comb begin
    end_found = 1'b0;
    end_ctx = '0;
    end_reason = END_EARLY;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic drained;
      drained = inflight_wb[c] == '0 && inflight_ro[c] == '0 && !(decide && pick == CTX_W'(c));
      if (!end_found && active[c]) begin
        if (early_seen[c]) begin
          end_found = 1'b1;
          end_ctx = CTX_W'(c);
          end_reason = END_EARLY;
        end else if (issued_all[c] && drained) begin
          end_found = 1'b1;
          end_ctx = CTX_W'(c);
          end_reason = END_CAP;
        end else if (bank.stop[c] && drained) begin
          end_found = 1'b1;
          end_ctx = CTX_W'(c);
          end_reason = bank.evict[c] ? END_EVICT : END_ABORT;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synd.end_valid <= 1'b0;
      bank.done <= 1'b0;
    end else begin
      synd.end_valid <= end_found;
      bank.done <= end_found;
    end
  end

  always_ff @(posedge clk) begin
    if (end_found) begin
      synd.end_ctx <= end_ctx;
      synd.end_reason <= end_reason;
      synd.end_iterations <= iteration[end_ctx];
      bank.done_ctx <= end_ctx;
    end
  end

  // Layer starts, for the scheduler's share accounting. The report waits a
  // cycle and takes the layer from the generator's registers, so the cost does
  // not hang off the pick.
  assign layer_edges = LAYER_COST_W'(gen_row_end - gen_row_start);
  assign layer_cost  = layer_edges * (LAYER_COST_W'(gen_fold) + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_started   <= 1'b0;
      ctl.layer_valid <= 1'b0;
    end else begin
      layer_started   <= decide;
      ctl.layer_valid <= layer_started;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) started_valid <= 1'b0;
    else started_valid <= layer_started;
  end

  always_ff @(posedge clk) begin
    if (layer_started) begin
      ctl.layer_ctx <= gen_tag.ctx;
      ctl.layer_cost <= layer_cost;
      started_ctx <= gen_tag.ctx;
      started_layer <= gen_tag.layer;
      started_readonly <= gen_tag.readonly;
      started_edges <= layer_edges;
      started_cost <= layer_cost;
    end
  end

  // Utilization events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_busy <= 1'b0;
      ev_issue <= 1'b0;
      ev_multi <= 1'b0;
      ev_multi_issue <= 1'b0;
    end else begin
      int unsigned resident;
      resident = 0;
      for (int c = 0; c < CONTEXTS; c++) resident += int'(active[c]);
      ev_busy <= resident != 0;
      ev_issue <= issue;
      ev_multi <= resident >= 2;
      ev_multi_issue <= resident >= 2 && issue;
    end
  end

endmodule
