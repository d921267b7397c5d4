// Assertions for ly_ratercv
module ly_ratercv_chk
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic streaming,
    input logic head_valid,
    input logic head_first,
    input logic head_last,
    input logic [$clog2(LLRS_PER_CYCLE+1)-1:0] head_count,
    input logic active_buffer,
    input logic load,
    input logic beat_done,
    input logic next_buffer,
    input logic [6:0] in_flight_0,
    input logic [6:0] in_flight_1,
    input logic stage_read,
    input logic stage_buffer,
    input logic staged_valid,
    input logic staged_ready,
    input cb_t staged_cb,
    input logic staged_buffer,
    input err_e staged_err,
    input logic llr_ready,
    input logic [1:0][7:0] bank_full,
    input logic [1:0] bank_rmw_read,
    input logic [1:0] bank_rmw_buffer,
    input logic [1:0] bank_choice_ok,
    input logic [1:0] bank_write,
    input logic [1:0] bank_write_buffer,
    input logic [3:0] qm,
    input logic [2:0] phase,
    input logic [7:0][5:0] share
);

  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);

  // Beats at the head of the input queue: no first beat once a block has begun
  logic begun;
  always_ff @(posedge clk) begin
    if (!rst_n || load) begun <= 1'b0;
    else if (beat_done) begun <= 1'b1;
  end
  one_block_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) streaming && begun && head_valid |-> !head_first);
  full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_last |-> head_count == COUNT_W'(LLRS_PER_CYCLE));

  // Staging buffer ownership: a new code block and the stage port find no words in flight
  clear_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> (next_buffer ? in_flight_1 : in_flight_0) == '0);
  read_idle_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> (stage_buffer ? in_flight_1 : in_flight_0) == '0 &&
                                         !(streaming && stage_buffer == active_buffer));
  read_port_free_0 :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> !(bank_rmw_read[0] && bank_rmw_buffer[0] == stage_buffer));
  read_port_free_1 :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> !(bank_rmw_read[1] && bank_rmw_buffer[1] == stage_buffer));
  // The last write of a buffer lands before a stage read or a clear of it
  read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> !(bank_write[0] && bank_write_buffer[0] == stage_buffer) &&
                                         !(bank_write[1] && bank_write_buffer[1] == stage_buffer));
  clear_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !(bank_write[0] && bank_write_buffer[0] == next_buffer) &&
                                          !(bank_write[1] && bank_write_buffer[1] == next_buffer));

  // The add's choice of old word, made a cycle ahead, against the stages it meets
  forward_choice :
  assert property (@(posedge clk) disable iff (!rst_n) &bank_choice_ok);
  count_bound_0 :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_0 <= 7'd64);
  count_bound_1 :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_1 <= 7'd64);

  // Beat shares, open plus taken in each lane, against the Qm and phase in force
  logic [7:0][5:0] expected_share;
  always_comb begin
    for (int s = 0; s < 8; s++) begin
      expected_share[s] = '0;
      case (qm)
        4'd1: if (s == 0) expected_share[s] = 6'd32;
        4'd2: if (s < 2) expected_share[s] = 6'd16;
        4'd4: if (s < 4) expected_share[s] = 6'd8;
        4'd8: expected_share[s] = 6'd4;
        4'd6: if (s < 6) expected_share[s] = (s == int'(phase) || s == int'(phase) + 1) ? 6'd6 : 6'd5;
        default: expected_share[s] = '0;
      endcase
    end
  end
  share_follows_qm :
  assert property (@(posedge clk) disable iff (!rst_n) share == expected_share);

  // Staged report
  staged_stable :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && !staged_ready |=> staged_valid && $stable(
      staged_cb
  ) && $stable(
      staged_buffer
  ) && $stable(
      staged_err
  ));
  staged_fill_end :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && staged_err == ERR_NONE |-> staged_cb.fill_end != '0 &&
                                        staged_cb.fill_end <= staged_cb.ncb);
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !staged_valid && !llr_ready);

  // Coverage of the queue backpressure and of a lane stall
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) |bank_full);

endmodule

bind ly_ratercv ly_ratercv_chk u_ly_ratercv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .streaming(state == STREAM),
    .head_valid(head_valid),
    .head_first(head.first),
    .head_last(head.last),
    .head_count(head.count),
    .active_buffer(active_buffer),
    .load(load),
    .beat_done(beat_done),
    .next_buffer(next_buffer),
    .in_flight_0(in_flight[0]),
    .in_flight_1(in_flight[1]),
    .stage_read(stage.rd_en),
    .stage_buffer(stage.buffer),
    .staged_valid(staged.valid),
    .staged_ready(staged.ready),
    .staged_cb(staged.cb),
    .staged_buffer(staged.buffer),
    .staged_err(staged.err),
    .llr_ready(llr.ready),
    .bank_full(bank_full),
    .bank_rmw_read({g_bank[1].u_bank.issue_valid, g_bank[0].u_bank.issue_valid}),
    .bank_rmw_buffer({g_bank[1].u_bank.issue_buffer, g_bank[0].u_bank.issue_buffer}),
    .bank_write({g_bank[1].u_bank.write_valid, g_bank[0].u_bank.write_valid}),
    .bank_write_buffer({g_bank[1].u_bank.write_buffer, g_bank[0].u_bank.write_buffer}),
    .bank_choice_ok({
      !g_bank[1].u_bank.add_valid || (g_bank[1].u_bank.add_from_write == (g_bank[1].u_bank.write_valid &&
          g_bank[1].u_bank.write_buffer == g_bank[1].u_bank.add_buffer && g_bank[1].u_bank.write_row == g_bank[1].u_bank.add_row)
          && (g_bank[1].u_bank.add_from_write || g_bank[1].u_bank.add_from_late ||
          g_bank[1].u_bank.add_from_ram == g_bank[1].u_bank.word_valid[g_bank[1].u_bank.add_buffer][g_bank[1].u_bank.add_row])),
      !g_bank[0].u_bank.add_valid || (g_bank[0].u_bank.add_from_write == (g_bank[0].u_bank.write_valid &&
          g_bank[0].u_bank.write_buffer == g_bank[0].u_bank.add_buffer && g_bank[0].u_bank.write_row == g_bank[0].u_bank.add_row)
          && (g_bank[0].u_bank.add_from_write || g_bank[0].u_bank.add_from_late ||
          g_bank[0].u_bank.add_from_ram == g_bank[0].u_bank.word_valid[g_bank[0].u_bank.add_buffer][g_bank[0].u_bank.add_row]))
    }),
    .qm(qm),
    .phase(phase),
    .share({
      g_lane[7].u_lane.available + g_lane[7].u_lane.taken,
      g_lane[6].u_lane.available + g_lane[6].u_lane.taken,
      g_lane[5].u_lane.available + g_lane[5].u_lane.taken,
      g_lane[4].u_lane.available + g_lane[4].u_lane.taken,
      g_lane[3].u_lane.available + g_lane[3].u_lane.taken,
      g_lane[2].u_lane.available + g_lane[2].u_lane.taken,
      g_lane[1].u_lane.available + g_lane[1].u_lane.taken,
      g_lane[0].u_lane.available + g_lane[0].u_lane.taken
    })
);
