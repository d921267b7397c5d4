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
    input logic [BUF_W-1:0] active_buffer,
    input logic load,
    input logic beat_done,
    input logic [BUF_W-1:0] next_buffer,
    input logic report_pending,
    input logic [BUF_W-1:0] report_buffer,
    input logic [6:0] in_flight[STAGE_BUFFERS],
    input logic stage_read,
    input logic [BUF_W-1:0] stage_buffer,
    input logic staged_valid,
    input logic staged_ready,
    input cb_t staged_cb,
    input logic [BUF_W-1:0] staged_buffer,
    input err_e staged_err,
    input logic llr_valid,
    input logic llr_ready,
    input logic llr_first,
    input logic llr_last,
    input logic llr_err,
    input logic [$clog2(LLRS_PER_CYCLE+1)-1:0] llr_count,
    input cb_t llr_cb,
    input logic [BUF_W-1:0] llr_buffer,
    input logic abort_stage[STAGE_BUFFERS],
    input logic [1:0][7:0] bank_full,
    input logic [1:0] bank_rmw_read,
    input logic [1:0][BUF_W-1:0] bank_rmw_buffer,
    input logic [1:0] bank_choice_ok,
    input logic [1:0] bank_write,
    input logic [1:0][BUF_W-1:0] bank_write_buffer,
    input logic [3:0] qm,
    input logic [2:0] phase,
    input logic [7:0][5:0] share
);

  // Low in the cycle after an edge that saw rst_n low. A reset can last a
  // single cycle, and a property that spans its edge must not see the state
  // from before it.
  logic settled;

  always_ff @(posedge clk) settled <= rst_n;

  localparam int unsigned COUNT_W = $clog2(LLRS_PER_CYCLE + 1);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;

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
  assert property (@(posedge clk) disable iff (!rst_n) load |-> in_flight[next_buffer] == '0);
  clear_not_reported :
  assert property (@(posedge clk) disable iff (!rst_n) load && report_pending |-> next_buffer != report_buffer);
  stage_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> int'(stage_buffer) < STAGE_BUFFERS);
  read_idle_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) stage_read |-> in_flight[stage_buffer] == '0 &&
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
  for (genvar b = 0; b < STAGE_BUFFERS; b++) begin : g_count
    count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[b] <= 7'd64);
  end

  // Blocks from their first beat to their staged report, in arrival order,
  // with the marks each one earned: a deadline stop of its own buffer, an
  // empty closing beat, or a read error on its last beat
  logic [SLOTS-1:0] slot_valid;
  logic [TAG_W-1:0] slot_tag[SLOTS];
  logic [C_W-1:0] slot_cb[SLOTS];
  logic [BUF_W-1:0] slot_buffer[SLOTS];
  logic [SLOTS-1:0] slot_aborted;
  logic [SLOTS-1:0] slot_tail;
  logic [SLOTS-1:0] slot_err;
  logic [SLOT_W-1:0] slot_in;
  logic [SLOT_W-1:0] slot_out;
  logic [SLOT_W-1:0] slot_last;
  logic [SLOT_W:0] slot_count;
  logic arrival_clash;

  // Abort bits over every buffer number, past the last one not aborted
  logic [(1<<BUF_W)-1:0] stage_abort;

  always_comb begin
    stage_abort = '0;
    for (int b = 0; b < STAGE_BUFFERS; b++) stage_abort[b] = abort_stage[b];
  end

  always_comb begin
    arrival_clash = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i] && slot_buffer[i] == llr_buffer) arrival_clash = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_aborted <= '0;
      slot_tail <= '0;
      slot_err <= '0;
      slot_in <= '0;
      slot_out <= '0;
      slot_last <= '0;
      slot_count <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_tag[i] <= '0;
        slot_cb[i] <= '0;
        slot_buffer[i] <= '0;
      end
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_valid[i] && stage_abort[slot_buffer[i]]) slot_aborted[i] <= 1'b1;
      end

      if (llr_valid && llr_ready && llr_last) begin
        slot_tail[llr_first ? slot_in : slot_last] <= (llr_count == '0);
        slot_err[llr_first ? slot_in : slot_last] <= llr_err;
      end

      if (staged_valid && staged_ready) begin
        slot_valid[slot_out] <= 1'b0;
        slot_out <= slot_out + 1'b1;
      end

      if (llr_valid && llr_ready && llr_first) begin
        slot_valid[slot_in] <= 1'b1;
        slot_tag[slot_in] <= llr_cb.tag;
        slot_cb[slot_in] <= llr_cb.cb;
        slot_buffer[slot_in] <= llr_buffer;
        slot_aborted[slot_in] <= stage_abort[llr_buffer];
        if (!llr_last) begin
          slot_tail[slot_in] <= 1'b0;
          slot_err[slot_in] <= 1'b0;
        end
        slot_last <= slot_in;
        slot_in <= slot_in + 1'b1;
      end

      slot_count <= slot_count + (SLOT_W + 1)'(llr_valid && llr_ready && llr_first) - (SLOT_W + 1)'(staged_valid && staged_ready);
    end
  end

  // At most one block per staging buffer, each on its own buffer
  blocks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(slot_count) <= STAGE_BUFFERS);
  arrival_own_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_ready && llr_first |-> !arrival_clash);
  // Reports leave in the order the blocks came, each with its own marks
  staged_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid |-> slot_valid[slot_out] && staged_cb.tag == slot_tag[slot_out] &&
                                  staged_cb.cb == slot_cb[slot_out] && staged_buffer == slot_buffer[slot_out]);
  staged_clean :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && staged_err == ERR_NONE |-> !slot_tail[slot_out] && !slot_err[slot_out]);
  staged_read_error :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && staged_err == ERR_LLR_READ |-> slot_err[slot_out] && !slot_tail[slot_out]);
  staged_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && staged_err == ERR_DEADLINE |-> slot_aborted[slot_out] || slot_tail[slot_out]);
  staged_marked :
  assert property (@(posedge clk) disable iff (!rst_n) staged_valid && (slot_tail[slot_out] || slot_err[slot_out]) |-> staged_err != ERR_NONE);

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
  assert property (@(posedge clk) disable iff (!rst_n || !settled) staged_valid && !staged_ready |=> staged_valid && $stable(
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
    .report_pending(report_pending),
    .report_buffer(report_buffer),
    .in_flight(in_flight),
    .stage_read(stage.rd_en),
    .stage_buffer(stage.buffer),
    .staged_valid(staged.valid),
    .staged_ready(staged.ready),
    .staged_cb(staged.cb),
    .staged_buffer(staged.buffer),
    .staged_err(staged.err),
    .llr_valid(llr.valid),
    .llr_ready(llr.ready),
    .llr_first(llr.first),
    .llr_last(llr.last),
    .llr_err(llr.err),
    .llr_count(llr.count),
    .llr_cb(llr.cb),
    .llr_buffer(llr.buffer),
    .abort_stage(ctl.abort_stage),
    .bank_full(bank_full),
    .bank_rmw_read({g_bank[1].u_bank.issue_valid, g_bank[0].u_bank.issue_valid}),
    .bank_rmw_buffer({g_bank[1].u_bank.issue_buffer, g_bank[0].u_bank.issue_buffer}),
    .bank_write({g_bank[1].u_bank.write_valid, g_bank[0].u_bank.write_valid}),
    .bank_write_buffer({g_bank[1].u_bank.write_buffer, g_bank[0].u_bank.write_buffer}),
    .bank_choice_ok({
      !g_bank[1].u_bank.add_valid || (g_bank[1].u_bank.add_from_write == (g_bank[1].u_bank.write_valid &&
          g_bank[1].u_bank.write_buffer == g_bank[1].u_bank.add_buffer && g_bank[1].u_bank.write_row == g_bank[1].u_bank.add_row)
          && (g_bank[1].u_bank.add_from_write || g_bank[1].u_bank.add_from_late ||
          g_bank[1].u_bank.add_from_ram == g_bank[1].u_bank.valid_view[g_bank[1].u_bank.add_buffer][g_bank[1].u_bank.add_row])),
      !g_bank[0].u_bank.add_valid || (g_bank[0].u_bank.add_from_write == (g_bank[0].u_bank.write_valid &&
          g_bank[0].u_bank.write_buffer == g_bank[0].u_bank.add_buffer && g_bank[0].u_bank.write_row == g_bank[0].u_bank.add_row)
          && (g_bank[0].u_bank.add_from_write || g_bank[0].u_bank.add_from_late ||
          g_bank[0].u_bank.add_from_ram == g_bank[0].u_bank.valid_view[g_bank[0].u_bank.add_buffer][g_bank[0].u_bank.add_row]))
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

// Assertions for ly_ratercv_bank: each queued word's age against the stamp of
// steps it would have carried through its queue
module ly_ratercv_bank_chk #(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned AGE_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic [STREAMS-1:0] push,
    input logic [STREAMS-1:0] pop,
    input logic [STREAMS-1:0] queue_valid,
    input logic [1:0] queue_level[STREAMS],
    input logic [AGE_W-1:0] head_age[STREAMS],
    input logic [AGE_W-1:0] second_age[STREAMS]
);

  // Stamp and the two-word queue of pushed stamps per sub-stream
  logic [AGE_W-1:0] stamp;
  logic [AGE_W-1:0] pushed[STREAMS][2];
  logic [STREAMS-1:0] wr_slot;
  logic [STREAMS-1:0] rd_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= '0;
      wr_slot <= '0;
      rd_slot <= '0;
    end else begin
      if (step) stamp <= stamp + 1'b1;
      for (int s = 0; s < STREAMS; s++) begin
        if (push[s]) pushed[s][wr_slot[s]] <= stamp;
        wr_slot[s] <= wr_slot[s] ^ push[s];
        rd_slot[s] <= rd_slot[s] ^ pop[s];
      end
    end
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    head_age_from_stamp :
    assert property (@(posedge clk) disable iff (!rst_n) queue_valid[s] |-> head_age[s] == AGE_W'(stamp - pushed[s][rd_slot[s]]));
    second_age_from_stamp :
    assert property (@(posedge clk) disable iff (!rst_n) queue_level[s] == 2'd2 |->
                                           second_age[s] == AGE_W'(stamp - pushed[s][!rd_slot[s]]));
  end

endmodule

bind ly_ratercv_bank ly_ratercv_bank_chk #(
    .STREAMS(STREAMS),
    .AGE_W(AGE_W)
) u_ly_ratercv_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .push(push_valid & queue_ready),
    .pop(queue_pop),
    .queue_valid(queue_valid),
    .queue_level(queue_level),
    .head_age(head_age),
    .second_age(second_age)
);
