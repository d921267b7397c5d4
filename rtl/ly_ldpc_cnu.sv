// Engine datapath from the APP read to the new check record. Each word is rotated
// into row order, the old check message is subtracted, and the per-lane minimum
// finder builds the pass's record, which goes to the check-node RAM, the write-back
// record buffer and, as an unsatisfied-row vector, to the terminator.
module ly_ldpc_cnu
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue,
    input edge_tag_t issue_tag,
    input logic [V2C_PTR_W-1:0] issue_slot,
    input wb_edge_t issue_edge,
    input logic [ZC_W-1:0] issue_down,
    input logic [ZC_W-1:0] issue_up,
    input logic [LANES-1:0] lane_mask[CONTEXTS],
    ly_core_bank_if.engine bank,
    ly_core_synd_if.engine synd,
    output logic ro_layer_done,
    output logic [CTX_W-1:0] ro_layer_ctx,
    output logic wb_edge_read,
    output logic wb_pass_read,
    output logic wb_write,
    output logic [CTX_W-1:0] wb_write_ctx,
    output logic [APP_ADDR_W-1:0] wb_write_addr,
    output logic wb_layer_done,
    output logic [CTX_W-1:0] wb_layer_ctx
);

  localparam int unsigned V2C_W = APP_W + 1;

  typedef logic signed [APP_W-1:0] app_t;

  function automatic app_t saturate(input logic signed [APP_W+1:0] value);
    if (value > (APP_W + 2)'(APP_MAX)) return app_t'(APP_MAX);
    if (value < -(APP_W + 2)'(APP_MAX)) return app_t'(-APP_MAX);
    return app_t'(value);
  endfunction

  function automatic logic [CN_MAG_W-1:0] decrement(input logic [CN_MAG_W-1:0] value);
    return (value > CN_MAG_W'(CN_OFFSET)) ? value - CN_MAG_W'(CN_OFFSET) : '0;
  endfunction

  // Stage tags
  logic t1_valid;
  logic t2_valid;
  logic t3_valid;
  logic t4_valid;
  edge_tag_t t1_tag;
  edge_tag_t t2_tag;
  edge_tag_t t3_tag;
  edge_tag_t t4_tag;
  logic [V2C_PTR_W-1:0] t1_slot;
  logic [V2C_PTR_W-1:0] t2_slot;
  logic [V2C_PTR_W-1:0] t3_slot;
  logic [V2C_PTR_W-1:0] t4_slot;
  logic [ZC_W-1:0] t1_down;
  logic [ZC_W-1:0] t1_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      t4_valid <= 1'b0;
    end else begin
      t1_valid <= issue;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid;
      t4_valid <= t3_valid;
    end
  end

  always_ff @(posedge clk) begin
    t1_tag  <= issue_tag;
    t1_slot <= issue_slot;
    t1_down <= issue_down;
    t1_up   <= issue_up;
    t2_tag  <= t1_tag;
    t2_slot <= t1_slot;
    t3_tag  <= t2_tag;
    t3_slot <= t2_slot;
    t4_tag  <= t3_tag;
    t4_slot <= t3_slot;
  end

  // Rotation into row order. The first stage only selects the context's word
  // and masks it, because it starts at the APP RAMs of all contexts.
  logic [LANES-1:0][APP_W-1:0] rotated;

  ly_shifter #(
      .WIDTH(APP_W),
      .FIRST_LEVELS(0),
      .LAST_LEVELS(4)
  ) u_rotate (
      .clk(clk),
      .in_data(bank.app_rd_data),
      .lane_mask(lane_mask[ctx_slot(t1_tag.ctx)]),
      .down(t1_down),
      .up(t1_up),
      .out_data(rotated)
  );

  // Old check record, read two stages after the APP word so that it lands
  // together with the rotated word of the pass's first circulant
  logic [LANES-1:0] old_parity;
  logic [LANES-1:0][CN_MAG_W-1:0] old_mag1;
  logic [LANES-1:0][CN_MAG_W-1:0] old_mag2;
  logic [LANES-1:0][EDGE_W-1:0] old_index;
  logic [LANES-1:0][ROW_DEGREE_MAX-1:0] old_signs;

  assign bank.cn_rd_en   = t2_valid && t2_tag.edge_first && !t2_tag.readonly && !t2_tag.first_iter;
  assign bank.cn_rd_ctx  = t2_tag.ctx;
  assign bank.cn_rd_addr = CN_ADDR_W'(t2_tag.layer) * CN_ADDR_W'(FOLD_MAX) + CN_ADDR_W'(t2_tag.pass);

  always_ff @(posedge clk) begin
    if (t3_valid && t3_tag.edge_first && !t3_tag.readonly && !t3_tag.first_iter) begin
      for (int i = 0; i < LANES; i++) begin
        old_parity[i] <= ^bank.cn_rd_data[i].signs;
        old_mag1[i]   <= decrement(bank.cn_rd_data[i].min1);
        old_mag2[i]   <= decrement(bank.cn_rd_data[i].min2);
        old_index[i]  <= bank.cn_rd_data[i].index;
        old_signs[i]  <= bank.cn_rd_data[i].signs;
      end
    end
  end

  // Old check message of each edge, formed in T3 for the subtraction in T4, so
  // that the finder and the record write in T4 start from a register. The
  // first edge of a pass, always at position 0, takes it from the record being
  // read, and later edges from the registered record. A read-only pass needs
  // none.
  logic [LANES-1:0][APP_W-1:0] t4_message;

  // Signs over every value of an edge position, zero from ROW_DEGREE_MAX on
  localparam int unsigned POSITIONS = 1 << EDGE_W;
  logic [LANES-1:0][POSITIONS-1:0] sign_view;

  always_comb begin
    for (int i = 0; i < LANES; i++) sign_view[i] = POSITIONS'(old_signs[i]);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic [APP_W-1:0] size;
      logic sign;
      if (t3_tag.edge_first) begin
        sign = ^bank.cn_rd_data[i].signs ^ bank.cn_rd_data[i].signs[0];
        size = APP_W'((bank.cn_rd_data[i].index == '0) ? decrement(bank.cn_rd_data[i].min2) : decrement(bank.cn_rd_data[i].min1));
      end else begin
        sign = old_parity[i] ^ sign_view[i][t3_tag.pos];
        size = APP_W'((t3_tag.pos == old_index[i]) ? old_mag2[i] : old_mag1[i]);
      end
      if (t3_tag.first_iter || t3_tag.readonly) t4_message[i] <= '0;
      else t4_message[i] <= sign ? -size : size;
    end
  end

  // Stage T4: variable-to-check messages and the minimum finder
  logic [LANES-1:0][APP_W-1:0] v2c;
  logic [LANES-1:0][CN_MAG_W-1:0] magnitude;
  logic [LANES-1:0] hard;
  logic [LANES-1:0] zero;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      app_t value;
      app_t message;
      app_t absolute;
      value = app_t'(rotated[i]);
      message = app_t'(t4_message[i]);
      v2c[i] = saturate((APP_W + 2)'(value) - (APP_W + 2)'(message));
      absolute = v2c[i][APP_W-1] ? -app_t'(v2c[i]) : app_t'(v2c[i]);
      magnitude[i] = (absolute > app_t'(CN_MAX)) ? CN_MAG_W'(CN_MAX) : CN_MAG_W'(absolute);
      hard[i] = rotated[i][APP_W-1];
      zero[i] = rotated[i] == '0;
    end
  end

  logic [LANES-1:0][CN_MAG_W-1:0] acc_min1;
  logic [LANES-1:0][CN_MAG_W-1:0] acc_min2;
  logic [LANES-1:0][EDGE_W-1:0] acc_index;
  logic [LANES-1:0][ROW_DEGREE_MAX-1:0] acc_signs;
  logic [LANES-1:0] acc_parity;
  logic [LANES-1:0] acc_zero;
  logic [LANES-1:0][CN_MAG_W-1:0] next_min1;
  logic [LANES-1:0][CN_MAG_W-1:0] next_min2;
  logic [LANES-1:0][EDGE_W-1:0] next_index;
  logic [LANES-1:0][ROW_DEGREE_MAX-1:0] next_signs;
  logic [LANES-1:0] next_parity;
  logic [LANES-1:0] next_zero;
  logic acc_done;
  // verilator lint_off UNUSEDSIGNAL
  edge_tag_t acc_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [ROW_DEGREE_MAX-1:0] signs;
      signs = t4_tag.edge_first ? '0 : acc_signs[i];
      signs[t4_tag.pos] = v2c[i][APP_W-1];
      next_signs[i] = signs;
      if (t4_tag.edge_first) begin
        next_min1[i]   = magnitude[i];
        next_min2[i]   = CN_MAG_W'(CN_MAX);
        next_index[i]  = t4_tag.pos;
        next_parity[i] = hard[i];
        next_zero[i]   = zero[i];
      end else begin
        next_min1[i]   = acc_min1[i];
        next_min2[i]   = acc_min2[i];
        next_index[i]  = acc_index[i];
        next_parity[i] = acc_parity[i] ^ hard[i];
        next_zero[i]   = acc_zero[i] | zero[i];
        if (magnitude[i] < acc_min1[i]) begin
          next_min1[i]  = magnitude[i];
          next_min2[i]  = acc_min1[i];
          next_index[i] = t4_tag.pos;
        end else if (magnitude[i] < acc_min2[i]) begin
          next_min2[i] = magnitude[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t4_valid) begin
      acc_min1 <= next_min1;
      acc_min2 <= next_min2;
      acc_index <= next_index;
      acc_signs <= next_signs;
      acc_parity <= next_parity;
      acc_zero <= next_zero;
      acc_tag <= t4_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) acc_done <= 1'b0;
    else acc_done <= t4_valid && t4_tag.edge_last;
  end

  // v2c buffer, with the hard decision read so that the write-back can see a change
  logic [LANES-1:0][V2C_W-1:0] v2c_write_data;
  logic [LANES-1:0][V2C_W-1:0] v2c_read_data;
  logic [V2C_PTR_W-1:0] v2c_rptr;

  always_comb begin
    for (int i = 0; i < LANES; i++) v2c_write_data[i] = {hard[i], v2c[i]};
  end

  ly_ram_1r1w #(
      .WIDTH(LANES * V2C_W),
      .DEPTH(V2C_DEPTH),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_v2c (
      .clk(clk),
      .rd_en(wb_edge_read),
      .rd_addr(v2c_rptr),
      .rd_data(v2c_read_data),
      .wr_en(t4_valid && !t4_tag.readonly),
      .wr_addr(t4_slot),
      .wr_data(v2c_write_data)
  );

  // Write-back address and rotation of every slot, and the pass's last slot
  wb_edge_t edge_table[V2C_DEPTH];
  logic [V2C_DEPTH-1:0] last_table;

  always_ff @(posedge clk) begin
    if (issue && !issue_tag.readonly) begin
      edge_table[issue_slot] <= issue_edge;
      last_table[issue_slot] <= issue_tag.edge_last;
    end
  end

  // Write-back record, stored from the finder's last update so that the
  // write-back can read it in the cycle the accumulator settles
  logic record_push;
  logic [PASS_PTR_W-1:0] rec_wptr;
  logic [PASS_PTR_W-1:0] rec_rptr;
  wb_rec_t [LANES-1:0] record_write;
  wb_rec_t [LANES-1:0] record_read;
  logic [PASS_DEPTH-1:0] unsat_table;
  logic record_unsat;

  assign record_push  = t4_valid && t4_tag.edge_last && !t4_tag.readonly;
  assign record_unsat = |((next_parity | next_zero) & lane_mask[ctx_slot(t4_tag.ctx)]);

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      record_write[i].sign  = ^next_signs[i];
      record_write[i].index = next_index[i];
      record_write[i].mag2  = decrement(next_min2[i]);
      record_write[i].mag1  = decrement(next_min1[i]);
    end
  end

  ly_ram_1r1w #(
      .WIDTH(LANES * WB_REC_W),
      .DEPTH(PASS_DEPTH),
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_record (
      .clk(clk),
      .rd_en(wb_edge_read),
      .rd_addr(rec_rptr),
      .rd_data(record_read),
      .wr_en(record_push),
      .wr_addr(rec_wptr),
      .wr_data(record_write)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_wptr <= '0;
    end else if (record_push) begin
      rec_wptr <= rec_wptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) unsat_table[rec_wptr] <= record_unsat;
  end

  // Stage T5: the finished record goes to the check-node RAM and the terminator
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      bank.cn_wr_data[i].signs = acc_signs[i];
      bank.cn_wr_data[i].index = acc_index[i];
      bank.cn_wr_data[i].min2  = acc_min2[i];
      bank.cn_wr_data[i].min1  = acc_min1[i];
    end
  end

  assign bank.cn_wr_en   = acc_done && !acc_tag.readonly;
  assign bank.cn_wr_ctx  = acc_tag.ctx;
  assign bank.cn_wr_addr = CN_ADDR_W'(acc_tag.layer) * CN_ADDR_W'(FOLD_MAX) + CN_ADDR_W'(acc_tag.pass);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synd.pass_valid <= 1'b0;
      ro_layer_done   <= 1'b0;
    end else begin
      synd.pass_valid <= acc_done;
      ro_layer_done   <= acc_done && acc_tag.readonly && acc_tag.pass_last;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done) begin
      synd.pass_ctx <= acc_tag.ctx;
      synd.pass_first <= acc_tag.pass_first;
      synd.pass_last <= acc_tag.pass_last;
      synd.pass_readonly <= acc_tag.readonly;
      synd.pass_iter_first <= acc_tag.iter_first;
      synd.pass_iter_last <= acc_tag.iter_last;
      synd.pass_unsat <= (acc_parity | acc_zero) & lane_mask[ctx_slot(acc_tag.ctx)];
      ro_layer_ctx <= acc_tag.ctx;
    end
  end

  // Write-back
  ly_ldpc_wb u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .record_push(record_push),
      .edge_read(wb_edge_read),
      .pass_read(wb_pass_read),
      .v2c_rptr(v2c_rptr),
      .rec_rptr(rec_rptr),
      .edge_table(edge_table),
      .last_table(last_table),
      .unsat_table(unsat_table),
      .v2c_data(v2c_read_data),
      .record_data(record_read),
      .lane_mask(lane_mask),
      .bank(bank),
      .synd(synd),
      .write(wb_write),
      .write_ctx(wb_write_ctx),
      .write_addr(wb_write_addr),
      .layer_done(wb_layer_done),
      .layer_ctx(wb_layer_ctx)
  );

endmodule
