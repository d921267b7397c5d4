// Write-back of finished passes in issue order, one circulant per cycle. The new
// check message is added to the buffered v2c word, the result is rotated back into
// column order and written, and the layer's last write reports whether any hard
// decision changed and whether every row of the layer was satisfied when read.
module ly_ldpc_wb
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic record_push,
    output logic edge_read,
    output logic pass_read,
    output logic [V2C_PTR_W-1:0] v2c_rptr,
    output logic [PASS_PTR_W-1:0] rec_rptr,
    input wb_edge_t edge_table[V2C_DEPTH],
    input logic [V2C_DEPTH-1:0] last_table,
    input logic [PASS_DEPTH-1:0] unsat_table,
    input logic [LANES-1:0][APP_W:0] v2c_data,
    input wb_rec_t [LANES-1:0] record_data,
    input logic [LANES-1:0] lane_mask[CONTEXTS],
    ly_core_bank_if.engine bank,
    ly_core_synd_if.engine synd,
    output logic write,
    output logic [CTX_W-1:0] write_ctx,
    output logic [APP_ADDR_W-1:0] write_addr,
    output logic layer_done,
    output logic [CTX_W-1:0] layer_ctx
);

  typedef logic signed [APP_W-1:0] app_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [APP_ADDR_W-1:0] addr;
    logic layer_first;
    logic layer_last;
    logic unsat;
  } write_tag_t;

  function automatic app_t saturate(input logic signed [APP_W+1:0] value);
    if (value > (APP_W + 2)'(APP_MAX)) return app_t'(APP_MAX);
    if (value < -(APP_W + 2)'(APP_MAX)) return app_t'(-APP_MAX);
    return app_t'(value);
  endfunction

  // Edge sequencer: a pass is read once its record is stored, and ends at the
  // slot marked as its last edge
  logic [PASS_PTR_W:0] records;

  assign edge_read = records != '0;
  assign pass_read = edge_read && last_table[v2c_rptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records  <= '0;
      v2c_rptr <= '0;
      rec_rptr <= '0;
    end else begin
      records <= records + (PASS_PTR_W + 1)'(record_push) - (PASS_PTR_W + 1)'(pass_read);
      if (edge_read) v2c_rptr <= v2c_rptr + 1'b1;
      if (pass_read) rec_rptr <= rec_rptr + 1'b1;
    end
  end

  // Stage W1: RAM data arrives, new APP values and changed decisions
  logic w1_valid;
  wb_edge_t w1_edge;
  logic w1_unsat;

  always_ff @(posedge clk) begin
    if (!rst_n) w1_valid <= 1'b0;
    else w1_valid <= edge_read;
  end

  always_ff @(posedge clk) begin
    if (edge_read) begin
      w1_edge  <= edge_table[v2c_rptr];
      w1_unsat <= unsat_table[rec_rptr];
    end
  end

  logic [LANES-1:0][APP_W-1:0] updated;
  logic [LANES-1:0] flipped;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      app_t value;
      app_t message;
      logic [APP_W-1:0] size;
      logic sign;
      value = app_t'(v2c_data[i][APP_W-1:0]);
      size = APP_W'((w1_edge.pos == record_data[i].index) ? record_data[i].mag2 : record_data[i].mag1);
      sign = record_data[i].sign ^ value[APP_W-1];
      message = sign ? -app_t'(size) : app_t'(size);
      updated[i] = saturate((APP_W + 2)'(value) + (APP_W + 2)'(message));
      flipped[i] = (updated[i][APP_W-1] != v2c_data[i][APP_W]) && lane_mask[ctx_slot(w1_edge.ctx)][i];
    end
  end

  // Rotation back into column order. The add after the RAM reads takes the
  // first stage alone, and the last stage, which drives the APP write
  // directly, does one level, so that both RAM paths stay short.
  logic [LANES-1:0][APP_W-1:0] restored;

  ly_shifter #(
      .WIDTH(APP_W),
      .FIRST_LEVELS(0),
      .LAST_LEVELS(1),
      .OUTPUT_REG(1'b0)
  ) u_restore (
      .clk(clk),
      .in_data(updated),
      .lane_mask(lane_mask[ctx_slot(w1_edge.ctx)]),
      .down(w1_edge.down),
      .up(w1_edge.up),
      .out_data(restored)
  );

  // Stages W2 and W3: carry the tag and flags along the shifter
  logic w2_valid;
  logic w3_valid;
  write_tag_t w2_tag;
  write_tag_t w3_tag;
  logic [LANES-1:0] w2_flipped;
  logic w3_changed;
  logic layer_changed;
  logic layer_unsat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
      w3_valid <= 1'b0;
    end else begin
      w2_valid <= w1_valid;
      w3_valid <= w2_valid;
    end
  end

  always_ff @(posedge clk) begin
    w2_tag <= '{ctx: w1_edge.ctx, addr: w1_edge.addr, layer_first: w1_edge.layer_first, layer_last: w1_edge.layer_last, unsat: w1_unsat};
    w2_flipped <= flipped;
    w3_tag <= w2_tag;
    w3_changed <= |w2_flipped;
  end

  // Stage W3: APP write and the layer's flags
  assign bank.app_wr_en = w3_valid;
  assign bank.app_wr_ctx = w3_tag.ctx;
  assign bank.app_wr_addr = w3_tag.addr;
  assign bank.app_wr_data = restored;
  assign write = w3_valid;
  assign write_ctx = w3_tag.ctx;
  assign write_addr = w3_tag.addr;

  always_ff @(posedge clk) begin
    if (w3_valid) begin
      layer_changed <= w3_tag.layer_first ? w3_changed : (layer_changed | w3_changed);
      layer_unsat   <= w3_tag.layer_first ? w3_tag.unsat : (layer_unsat | w3_tag.unsat);
    end
  end

  assign layer_done = w3_valid && w3_tag.layer_last;
  assign layer_ctx = w3_tag.ctx;
  assign synd.layer_valid = layer_done;
  assign synd.layer_ctx = w3_tag.ctx;
  assign synd.layer_changed = w3_tag.layer_first ? w3_changed : (layer_changed | w3_changed);
  assign synd.layer_satisfied = !(w3_tag.layer_first ? w3_tag.unsat : (layer_unsat | w3_tag.unsat));

endmodule
