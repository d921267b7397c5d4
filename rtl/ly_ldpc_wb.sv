// Write-back of finished passes in issue order, one circulant per cycle. The new
// check message is added to the buffered v2c word, the result is rotated back into
// column order and written, and the layer's last write reports whether any hard
// decision changed.
module ly_ldpc_wb
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pass_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wb_pass_t pass_head,
    // verilator lint_on UNUSEDSIGNAL
    output logic pass_pop,
    output logic edge_read,
    output logic pass_read,
    output logic [V2C_PTR_W-1:0] v2c_rptr,
    output logic [PASS_PTR_W-1:0] rec_rptr,
    input wb_edge_t edge_table[V2C_DEPTH],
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

  function automatic app_t saturate(input logic signed [APP_W+1:0] value);
    if (value > (APP_W + 2)'(APP_MAX)) return app_t'(APP_MAX);
    if (value < -(APP_W + 2)'(APP_MAX)) return app_t'(-APP_MAX);
    return app_t'(value);
  endfunction

  // Edge sequencer
  logic busy;
  logic [EDGE_W-1:0] left;
  logic last_edge;

  always_comb begin
    pass_pop  = 1'b0;
    edge_read = 1'b0;
    last_edge = 1'b0;
    if (busy) begin
      edge_read = 1'b1;
      last_edge = left == EDGE_W'(1);
    end else if (pass_valid) begin
      pass_pop  = 1'b1;
      edge_read = 1'b1;
      last_edge = pass_head.degree == EDGE_W'(1);
    end
  end

  assign pass_read = edge_read && last_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      left <= '0;
      v2c_rptr <= '0;
      rec_rptr <= '0;
    end else begin
      if (edge_read) begin
        v2c_rptr <= v2c_rptr + 1'b1;
        if (last_edge) begin
          busy <= 1'b0;
          rec_rptr <= rec_rptr + 1'b1;
        end else begin
          busy <= 1'b1;
          left <= (busy ? left : pass_head.degree) - 1'b1;
        end
      end
    end
  end

  // Stage WB1: RAM data arrives
  logic w1_valid;
  wb_edge_t w1_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) w1_valid <= 1'b0;
    else w1_valid <= edge_read;
  end

  always_ff @(posedge clk) begin
    if (edge_read) w1_edge <= edge_table[v2c_rptr];
  end

  // New APP values and changed decisions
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
      flipped[i] = (updated[i][APP_W-1] != v2c_data[i][APP_W]) && lane_mask[w1_edge.ctx][i];
    end
  end

  // Stage WB2 onwards: rotate back, carry the tag along the shifter
  logic w2_valid;
  logic w3_valid;
  logic w4_valid;
  logic w5_valid;
  wb_edge_t w2_edge;
  wb_edge_t w3_edge;
  wb_edge_t w4_edge;
  // verilator lint_off UNUSEDSIGNAL
  wb_edge_t w5_edge;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0][APP_W-1:0] w2_word;
  logic [LANES-1:0] w2_flipped;
  logic w3_changed;
  logic w4_changed;
  logic w5_changed;
  logic layer_changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
      w3_valid <= 1'b0;
      w4_valid <= 1'b0;
      w5_valid <= 1'b0;
    end else begin
      w2_valid <= w1_valid;
      w3_valid <= w2_valid;
      w4_valid <= w3_valid;
      w5_valid <= w4_valid;
    end
  end

  always_ff @(posedge clk) begin
    w2_edge <= w1_edge;
    w2_word <= updated;
    w2_flipped <= flipped;
    w3_edge <= w2_edge;
    w3_changed <= |w2_flipped;
    w4_edge <= w3_edge;
    w4_changed <= w3_changed;
    w5_edge <= w4_edge;
    w5_changed <= w4_changed;
  end

  logic [LANES-1:0][APP_W-1:0] restored;

  ly_shifter #(
      .WIDTH(APP_W)
  ) u_restore (
      .clk(clk),
      .in_data(w2_word),
      .lane_mask(lane_mask[w2_edge.ctx]),
      .down(w2_edge.down),
      .up(w2_edge.up),
      .out_data(restored)
  );

  // Stage WB5: APP write and the layer's changed flag
  assign bank.app_wr_en = w5_valid;
  assign bank.app_wr_ctx = w5_edge.ctx;
  assign bank.app_wr_addr = w5_edge.addr;
  assign bank.app_wr_data = restored;
  assign write = w5_valid;
  assign write_ctx = w5_edge.ctx;
  assign write_addr = w5_edge.addr;

  always_ff @(posedge clk) begin
    if (w5_valid) layer_changed <= w5_edge.layer_first ? w5_changed : (layer_changed | w5_changed);
  end

  assign layer_done = w5_valid && w5_edge.layer_last;
  assign layer_ctx = w5_edge.ctx;
  assign synd.layer_valid = layer_done;
  assign synd.layer_ctx = w5_edge.ctx;
  assign synd.layer_changed = w5_edge.layer_first ? w5_changed : (layer_changed | w5_changed);

endmodule
