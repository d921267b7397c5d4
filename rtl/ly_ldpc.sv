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

  // Context state
  logic active[CONTEXTS];
  logic bg2[CONTEXTS];
  logic [FOLD_W-1:0] fold[CONTEXTS];
  logic [ZC_W-1:0] lanes_used[CONTEXTS];
  logic [LANES-1:0] lane_mask[CONTEXTS];
  logic [POW2_W-1:0] pow2[CONTEXTS];
  logic [ODD_W-1:0] odd_part[CONTEXTS];
  logic [SET_W-1:0] set_index[CONTEXTS];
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
  logic row_single[CONTEXTS];
  logic independent[CONTEXTS];
  logic [SCOREBOARD_DEPTH-1:0] pending[CONTEXTS];
  logic [1:0] settle[CONTEXTS];

  // Start of a context. The lifting-size factors follow the start by one cycle
  // and the lane mask by two, both well ahead of the context's first issue.
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  logic [ZC_W-1:0] start_zc;
  logic [FOLD_W-1:0] start_fold;
  logic [POW2_W-1:0] start_pow2;
  logic [ODD_W-1:0] start_odd;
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
    start_pow2 = '0;
    for (int j = 0; j < ZC_W; j++) begin
      if ((start_zc & ((ZC_W'(1) << j) - 1'b1)) == '0) start_pow2 = POW2_W'(j);
    end
    start_odd = ODD_W'(start_zc >> start_pow2);
    unique case (start_fold)
      2'd0: start_lanes = start_zc;
      2'd1: start_lanes = start_zc >> 1;
      // Zc / 3 as a multiply by 683 / 2048, which is exact for every Zc below 2048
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
  logic gen_edge_last;
  logic gen_row_single;
  logic gen_emit_last;

  // Front-end stages
  logic advance;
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

  // The end of a pass comes from flags registered with the edge, because the
  // edge's own compare was too slow for the pick and the end search behind it
  assign gen_emit_last = gen_busy && gen_edge_last && gen_tag.pass_last;
  assign decide = advance && pick_valid && (!gen_busy || gen_emit_last);

  // Next-layer rows and stall prediction
  ly_ldpc_stall u_stall (
      .clk(clk),
      .rst_n(rst_n),
      .start(bank.start),
      .start_ctx(bank.start_ctx),
      .bg2(bg2),
      .layers(layers),
      .layer(layer),
      .advance(advance),
      .issue(issue),
      .d_tag(d_tag),
      .inflight_wb(inflight_wb),
      .wb_layer_done(wb_layer_done),
      .wb_layer_ctx(wb_layer_ctx),
      .started_valid(started_valid),
      .started_ctx(started_ctx),
      .started_layer(started_layer),
      .started_readonly(started_readonly),
      .started_edges(started_edges),
      .started_cost(started_cost),
      .row_start(row_start),
      .row_end(row_end),
      .row_single(row_single),
      .independent(independent),
      .waits(waits)
  );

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
        set_index[c] <= SET_W'((start_odd - 1'b1) >> 1);
      end
      if (mask_valid && mask_ctx == CTX_W'(c)) begin
        for (int i = 0; i < LANES; i++) lane_mask[c][i] <= ZC_W'(i) < mask_lanes;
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
        gen_edge_last <= row_single[pick];
        gen_row_single <= row_single[pick];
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
        if (gen_edge_last) begin
          gen_edge <= gen_row_start;
          gen_edge_last <= gen_row_single;
          gen_tag.pass <= gen_tag.pass + 1'b1;
          gen_tag.pos <= '0;
          gen_tag.edge_first <= 1'b1;
          gen_tag.pass_first <= 1'b0;
          gen_tag.pass_last <= gen_tag.pass + 1'b1 == gen_fold;
        end else begin
          gen_edge <= gen_edge + 1'b1;
          gen_edge_last <= gen_edge + BG_EDGE_W'(2) == gen_row_end;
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
    gen_out.edge_last = gen_edge_last;
  end

  // Stages A to C
  ly_ldpc_addr u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .gen_busy(gen_busy),
      .gen_out(gen_out),
      .gen_edge(gen_edge),
      .gen_bg2(gen_bg2),
      .fold(fold),
      .lanes_used(lanes_used),
      .pow2(pow2),
      .odd_part(odd_part),
      .set_index(set_index),
      .c_valid(c_valid),
      .c_tag(c_tag),
      .c_addr(c_addr),
      .c_down(c_down),
      .c_up(c_up)
  );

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
      // A context picked this cycle is never drained here, because the pick
      // only takes ready contexts and neither a stopped nor a fully issued one
      // is ready, so the end search does not wait for the pick
      logic drained;
      drained = inflight_wb[c] == '0 && inflight_ro[c] == '0;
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
