// Layered offset min-sum engine. At every layer boundary it picks the next resident
// context round-robin and issues that layer, all passes back to back, one circulant
// per cycle. A scoreboard per context holds back any read of an APP word whose
// write-back is still in the pipeline, and a context issues nothing while one of
// its layers in flight could complete its early-termination run. The base-graph
// table orders each row's edges to shorten those waits, so that columns written
// by the layer before are read late and columns read by the layer after are
// written back early.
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

  localparam int unsigned APP_DEPTH = COLS_MAX * FOLD_MAX;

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
  logic [APP_DEPTH-1:0] pending[CONTEXTS];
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

  // End of decoding
  logic end_found;
  logic [CTX_W-1:0] end_ctx;
  end_e end_reason;

  // Readiness. The run test keeps a context quiet while a layer in flight could
  // complete its run, so the processed layers match the model exactly. A context
  // whose next layer still waits for a write-back is picked all the same and
  // stalls in stage D. Passing its turn on would put two dependent layers of one
  // context back to back, and their gap is the longest of all.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ready[c] = active[c] && settle[c] == '0 && !bank.stop[c] && !issued_all[c] && !early_seen[c]
          && (ROW_W + 1)'(synd.run[c]) + (ROW_W + 1)'(inflight_wb[c]) < (ROW_W + 1)'(layers[c])
          && inflight_wb[c] + inflight_ro[c] < INFLIGHT_W'(INFLIGHT_MAX);
    end
  end

  // Held contexts step aside while a context that is not held is ready. A context
  // whose last layer is still in flight and shares a column with its next one
  // would only wait in stage D for its own write-back, so it lets a held context
  // that would not wait fill that gap.
  always_comb begin
    logic free_ready;
    logic free_go;
    logic held_go;
    free_ready = 1'b0;
    free_go = 1'b0;
    held_go = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      waits[c] = inflight_wb[c] != '0 && !independent[c];
      free_ready |= ready[c] && !ctl.hold[c];
      free_go |= ready[c] && !ctl.hold[c] && !waits[c];
      held_go |= ready[c] && ctl.hold[c] && !waits[c];
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctl.hold[c]) eligible[c] = ready[c] && !free_go && (!waits[c] || !free_ready);
      else eligible[c] = ready[c] && !(waits[c] && held_go);
    end
  end

  // Round-robin pick. A context whose next layer shares no column with the layer
  // it just took keeps the engine for that layer too, once, because that layer
  // can issue at once while the other contexts' next layers may still wait for
  // their write-backs.
  assign pick_again = eligible[rr_last] && independent[rr_last] && !repeated;

  always_comb begin
    pick_valid = pick_again;
    pick = rr_last;
    for (int step = 1; step <= CONTEXTS; step++) begin
      logic [CTX_W-1:0] candidate;
      candidate = CTX_W'((32'(rr_last) + 32'(step)) % CONTEXTS);
      if (!pick_valid && eligible[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  assign gen_emit_last = gen_busy && gen_edge + 1'b1 == gen_row_end && gen_tag.pass == gen_fold;
  assign decide = advance && pick_valid && (!gen_busy || gen_emit_last);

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
      rr_last  <= '0;
      repeated <= 1'b0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [INFLIGHT_W-1:0] wb_count;
        logic [INFLIGHT_W-1:0] ro_count;
        logic [APP_DEPTH-1:0] marks;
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
        rr_last  <= pick;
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

  // Row bounds of each context's next layer, one cycle behind the layer index.
  // A context is never picked twice within three cycles, and a started context
  // waits a cycle before its first pick.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (bg2[c]) begin
        row_start[c]   <= BG2_ROW_START[layer[c]];
        row_end[c]     <= BG2_ROW_START[layer[c]+1];
        independent[c] <= BG2_INDEPENDENT[layer[c]];
      end else begin
        row_start[c]   <= BG1_ROW_START[layer[c]];
        row_end[c]     <= BG1_ROW_START[layer[c]+1];
        independent[c] <= BG1_INDEPENDENT[layer[c]];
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
  logic [ZC_W-1:0] gen_shift_value;
  logic [3:0] gen_pow2;

  always_comb begin
    if (gen_bg2) gen_shift_value = BG2_SHIFT[set_index[gen_tag.ctx]][$clog2(BG2_EDGES)'(gen_edge)];
    else gen_shift_value = BG1_SHIFT[set_index[gen_tag.ctx]][gen_edge];
    gen_pow2 = pow2[gen_tag.ctx];
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      a_tag  <= gen_out;
      a_pow2 <= gen_pow2;
      a_odd  <= odd_part[gen_tag.ctx];
      a_col  <= gen_bg2 ? BG2_COL[$clog2(BG2_EDGES)'(gen_edge)] : BG1_COL[gen_edge];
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
      unique case (fold[b_tag.ctx])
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

      passes = (FOLD_W + 1)'(fold[p_tag.ctx]) + 1'b1;
      size   = lanes_used[p_tag.ctx];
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

  assign d_pending = d_lookup_hit[d_tag.ctx];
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
  logic layer_started;
  logic [LAYER_COST_W-1:0] layer_edges;

  assign layer_edges = LAYER_COST_W'(gen_row_end - gen_row_start);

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
    if (layer_started) begin
      ctl.layer_ctx  <= gen_tag.ctx;
      ctl.layer_cost <= layer_edges * (LAYER_COST_W'(gen_fold) + 1'b1);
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
