// Job tracker of the result writer. Every fetched job is queued in its UE's completion order
// and counted per tag as its records, data bursts, responses and TB verdict come in. A job is
// ready once its counts are complete, and only the job at the head of its UE's order is a
// candidate, so a single round-robin pick over the tags gives completions in descriptor order
// per UE. The entry is built from the tag's counts, written as one beat, and the completion
// index moves when that write retires, whatever its response. As the entry is built, the loader
// is told that the job has ended and whether any of its records carries an error. A job with UCI
// is built only once the UCI unit reports its tag drained, and a pick that finds the tag still
// busy is given up, so the tag stays a candidate and the other UEs' completions go ahead.
module ly_wr_track
  import ly_pkg::*;
  import ly_wr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ly_cfg_if.unit    cfg,
    ly_stat_if.wr     stat,
    ly_job_if.dst     job,
    ly_verdict_if.dst verdict,
    ly_tag_if.src     tag_free,
    ly_ucitag_if.wr   uci_tag,

    // Job end to the loader's HARQ table
    output logic              end_valid,
    output logic [ TAG_W-1:0] end_tag,
    output logic [  UE_W-1:0] end_ue,
    output logic [HARQ_W-1:0] end_harq,
    output logic              end_clean,

    input logic    record_valid,
    input record_t record,

    input logic    retire_valid,
    input retire_t retire,

    output logic   burst_valid,
    input  logic   burst_ready,
    output burst_t burst,
    output logic   beat_valid,
    input  logic   beat_ready,
    output beat_t  beat
);

  localparam int unsigned ORDER_W = $clog2(TAGS_PER_UE);
  localparam int unsigned ORDER_COUNT_W = $clog2(TAGS_PER_UE + 1);

  typedef struct packed {
    logic [31:0] sw_tag;
    logic [15:0] slot;
    logic [HARQ_W-1:0] harq;
    logic [UE_W-1:0] ue;
  } cpl_fields_t;

  typedef enum logic [2:0] {
    B_IDLE,
    B_FETCH,
    B_READ,
    B_ADDRESS,
    B_SEND
  } build_e;

  // Per-tag job state
  logic live[JOBS];
  logic rejected[JOBS];
  logic issued[JOBS];
  logic is_head[JOBS];
  logic [C_W-1:0] cb_count[JOBS];
  err_e reject_code[JOBS];
  logic [C_W-1:0] records_done[JOBS];
  logic [C_W-1:0] data_done[JOBS];
  logic [C_W-1:0] decoded[JOBS];
  logic [C_W-1:0] passes[JOBS];
  logic [ITER_W-1:0] iterations[JOBS];
  logic cb_error_valid[JOBS];
  logic [C_W-1:0] cb_error_index[JOBS];
  err_e cb_error_code[JOBS];
  logic cb_failed[JOBS];
  logic write_error[JOBS];
  logic verdict_in[JOBS];
  logic verdict_ok[JOBS];
  logic uci_job[JOBS];
  logic [JOBS-1:0] ready_tags;

  // Per-UE completion order and ring position
  logic [TAG_W-1:0] order[UES][TAGS_PER_UE];
  logic [ORDER_W-1:0] order_head[UES];
  logic [ORDER_COUNT_W-1:0] order_count[UES];
  logic [15:0] cpl_idx[UES];
  logic phase[UES];

  // Events of this cycle
  logic accept;
  logic [TAG_W-1:0] accept_tag;
  logic [UE_W-1:0] accept_ue;
  logic cpl_retire;
  logic [TAG_W-1:0] retire_tag;
  logic [UE_W-1:0] retire_ue;

  assign job.ready = rst_n;
  assign accept = job.valid && job.ready;
  assign accept_tag = job.job.tag;
  assign accept_ue = job.job.ue;
  assign cpl_retire = retire_valid && (retire.src == SRC_CPL);
  assign retire_tag = retire.tag;
  assign retire_ue = retire.ue;

  always_comb begin
    for (int u = 0; u < UES; u++) stat.cpl_idx[u] = cpl_idx[u];
  end

  // Completion order per UE
  logic [ORDER_COUNT_W-1:0] count_after_pop;
  logic [ORDER_W-1:0] accept_slot;
  logic [ORDER_W-1:0] next_head_slot;
  logic next_head_valid;
  logic [TAG_W-1:0] next_head_tag;

  assign count_after_pop = order_count[accept_ue] - ORDER_COUNT_W'(cpl_retire && (retire_ue == accept_ue));
  assign accept_slot = order_head[accept_ue] + ORDER_W'(order_count[accept_ue]);
  assign next_head_slot = order_head[retire_ue] + 1'b1;
  assign next_head_valid = cpl_retire && (order_count[retire_ue] > ORDER_COUNT_W'(1));
  assign next_head_tag = order[retire_ue][next_head_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        order_head[u] <= '0;
        order_count[u] <= '0;
        cpl_idx[u] <= '0;
        phase[u] <= 1'b1;
      end
    end else begin
      if (accept) order[accept_ue][accept_slot] <= accept_tag;
      for (int u = 0; u < UES; u++) begin
        logic push;
        logic pop;
        push = accept && (accept_ue == UE_W'(u));
        pop  = cpl_retire && (retire_ue == UE_W'(u));
        order_count[u] <= order_count[u] + ORDER_COUNT_W'(push) - ORDER_COUNT_W'(pop);
        if (pop) begin
          order_head[u] <= order_head[u] + 1'b1;
          if (cpl_idx[u] + 16'd1 >= cfg.cpl_size[u]) begin
            cpl_idx[u] <= '0;
            phase[u]   <= !phase[u];
          end else begin
            cpl_idx[u] <= cpl_idx[u] + 16'd1;
          end
        end
      end
    end
  end

  // Completion candidates: ready, at the head of their UE and not yet picked
  logic [TAG_W-1:0] picked;
  logic [JOBS-1:0] after_picked;
  logic pick_found;
  logic [TAG_W-1:0] pick_index;
  build_e build_state;
  logic pick;
  logic uci_build;
  logic uci_retry;

  // Round robin from the tag after the last pick. The lowest set tag of each
  // vector is found with a prefix OR of log depth, because the plain priority
  // loop came out as a chain through every tag. The tags above the last pick
  // are kept as a mask, decoded from the registered pick in the fetch cycle,
  // since comparing every tag with the last pick added a wide decode to the
  // front of the search. No pick is taken before the build returns to idle.
  logic [JOBS-1:0] pick_onehot;

  always_comb begin
    logic [JOBS-1:0] ready_vector;
    logic [JOBS-1:0] upper;
    logic [JOBS-1:0] upper_below;
    logic [JOBS-1:0] ready_below;
    logic upper_found;
    for (int t = 0; t < JOBS; t++) begin
      ready_vector[t] = ready_tags[t];
      upper[t] = ready_tags[t] && after_picked[t];
    end

    // Bit t of each prefix is set when a lower tag is set
    upper_below = upper << 1;
    ready_below = ready_vector << 1;
    for (int level = 0; level < TAG_W; level++) begin
      upper_below = upper_below | (upper_below << (1 << level));
      ready_below = ready_below | (ready_below << (1 << level));
    end

    upper_found = |upper;
    pick_found = |ready_vector;
    pick_onehot = upper_found ? (upper & ~upper_below) : (ready_vector & ~ready_below);
    pick_index = '0;
    for (int t = 0; t < JOBS; t++) pick_index = pick_index | (pick_onehot[t] ? TAG_W'(t) : '0);
  end

  assign pick = (build_state == B_IDLE) && pick_found;

  // Ready vector, registered to keep the per-tag compares off the pick path
  for (genvar t = 0; t < JOBS; t++) begin : g_tag
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ready_tags[t] <= 1'b0;
        live[t] <= 1'b0;
        issued[t] <= 1'b0;
        is_head[t] <= 1'b0;
      end else begin
        ready_tags[t] <= live[t] && is_head[t] && !issued[t] && (rejected[t] || ((records_done[t] == cb_count[t]) &&
            (data_done[t] == decoded[t]) && (verdict_in[t] || cb_failed[t])));

        if (accept && accept_tag == TAG_W'(t)) begin
          live[t] <= 1'b1;
          issued[t] <= 1'b0;
          is_head[t] <= (count_after_pop == '0);
        end else begin
          if (cpl_retire && retire_tag == TAG_W'(t)) live[t] <= 1'b0;
          if (pick && pick_onehot[t]) issued[t] <= 1'b1;
          else if (uci_retry && picked == TAG_W'(t)) issued[t] <= 1'b0;
          if (cpl_retire && retire_tag == TAG_W'(t)) is_head[t] <= 1'b0;
          else if (next_head_valid && next_head_tag == TAG_W'(t)) is_head[t] <= 1'b1;
        end
      end
    end
  end

  // Job state updates; the syndrome and flags of a record only go to memory
  logic unused_record_fields;

  assign unused_record_fields = ^{record.syndrome, record.crc24b_ok, record.combined, record.flush_warn, record.reloaded};

  always_ff @(posedge clk) begin
    if (accept) begin
      rejected[accept_tag] <= (job.err != ERR_NONE);
      reject_code[accept_tag] <= job.err;
      cb_count[accept_tag] <= job.job.desc.c;
      records_done[accept_tag] <= '0;
      data_done[accept_tag] <= '0;
      decoded[accept_tag] <= '0;
      passes[accept_tag] <= '0;
      iterations[accept_tag] <= '0;
      cb_error_valid[accept_tag] <= 1'b0;
      cb_error_index[accept_tag] <= '0;
      cb_error_code[accept_tag] <= ERR_NONE;
      cb_failed[accept_tag] <= 1'b0;
      write_error[accept_tag] <= 1'b0;
      verdict_in[accept_tag] <= 1'b0;
      verdict_ok[accept_tag] <= 1'b0;
      uci_job[accept_tag] <= job.job.desc.uci;
    end

    // Records as they are formed
    if (record_valid) begin
      decoded[record.tag] <= decoded[record.tag] + C_W'(record.decoded);
      passes[record.tag]  <= passes[record.tag] + C_W'(record.pass);
      if (record.iterations > iterations[record.tag]) iterations[record.tag] <= record.iterations;
      if (!record.pass) cb_failed[record.tag] <= 1'b1;
      if (record.error != ERR_NONE && (!cb_error_valid[record.tag] || record.cb < cb_error_index[record.tag])) begin
        cb_error_valid[record.tag] <= 1'b1;
        cb_error_index[record.tag] <= record.cb;
        cb_error_code[record.tag]  <= record.error;
      end
    end

    // Retired data and status bursts
    if (retire_valid && retire.src != SRC_CPL) begin
      if (retire.err || retire.drop) write_error[retire_tag] <= 1'b1;
      if (retire.src == SRC_DATA && retire.cb_end) data_done[retire_tag] <= data_done[retire_tag] + 1'b1;
      if (retire.src == SRC_STATUS) records_done[retire_tag] <= records_done[retire_tag] + C_W'(retire.records);
    end

    // A verdict for a tag that has no job waiting for one is dropped
    if (verdict.valid && live[verdict.tag] && !rejected[verdict.tag]) begin
      verdict_in[verdict.tag] <= 1'b1;
      verdict_ok[verdict.tag] <= verdict.ok;
    end
  end

  // Completion entry build. The job RAM is read a cycle after the pick, from the registered tag,
  // because the round-robin search is too long to meet the RAM's address setup as well.
  cpl_fields_t fields;

  ly_ram_1r1w #(
      .WIDTH($bits(cpl_fields_t)),
      .DEPTH(JOBS),
      // Only a completing job is read, and no tag is accepted again before it is freed
      .HOLD_READ(1'b0),
      .READ_OLD(1'b0),
      .COLLIDE(1'b0)
  ) u_job_ram (
      .clk(clk),
      .rd_en(build_state == B_FETCH),
      .rd_addr(picked),
      .rd_data(fields),
      .wr_en(accept),
      .wr_addr(accept_tag),
      .wr_data({job.job.desc.sw_tag, job.job.slot, job.job.desc.harq, job.job.ue})
  );

  err_e job_code;
  logic job_rejected;
  logic [UE_W-1:0] build_ue;
  logic [15:0] build_slot;
  logic [CPL_BYTES*8-1:0] entry;
  logic tb_pass;
  logic burst_pending;
  logic beat_pending;
  logic [ADDR_W-1:0] entry_addr;

  // UCI state of the picked tag, asked for in the fetch cycle and answered in the read cycle
  assign uci_tag.query_tag = picked;
  assign uci_tag.query_c = cb_count[picked];
  assign uci_build = uci_job[picked] && !rejected[picked];
  assign uci_retry = (build_state == B_READ) && uci_build && !uci_tag.drained;

  always_comb begin
    job_code = ERR_NONE;
    if (rejected[picked]) job_code = reject_code[picked];
    else if (write_error[picked]) job_code = ERR_RESULT_WRITE;
    else if (cb_error_valid[picked]) job_code = cb_error_code[picked];
    else if (cb_failed[picked]) job_code = ERR_CB_FAIL;
    else if (!verdict_ok[picked]) job_code = ERR_TB_CRC;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_state   <= B_IDLE;
      burst_pending <= 1'b0;
      beat_pending  <= 1'b0;
      after_picked  <= '0;
    end else begin
      case (build_state)
        B_IDLE: begin
          if (pick) build_state <= B_FETCH;
        end
        B_FETCH: begin
          build_state <= B_READ;
          for (int t = 0; t < JOBS; t++) after_picked[t] <= TAG_W'(t) > picked;
        end
        B_READ:  build_state <= uci_retry ? B_IDLE : B_ADDRESS;
        B_ADDRESS: begin
          build_state   <= B_SEND;
          burst_pending <= 1'b1;
          beat_pending  <= 1'b1;
        end
        B_SEND: begin
          if (burst_ready) burst_pending <= 1'b0;
          if (beat_ready) beat_pending <= 1'b0;
          if ((!burst_pending || burst_ready) && (!beat_pending || beat_ready)) build_state <= B_IDLE;
        end
        default: build_state <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick) picked <= pick_index;

    if (build_state == B_READ) begin
      tb_pass <= (job_code == ERR_NONE);
      job_rejected <= rejected[picked];
      build_ue <= fields.ue;
      build_slot <= fields.slot;
      entry <= '0;
      entry[31:0] <= fields.sw_tag;
      entry[32+CPL_TB_PASS] <= (job_code == ERR_NONE);
      // Set only when every block passed, so it never depends on whether the verdict beat a failed block
      entry[32+CPL_TB_CRC_OK] <= !rejected[picked] && !cb_failed[picked] && verdict_in[picked] && verdict_ok[picked];
      entry[32+CPL_REJECTED] <= rejected[picked];
      entry[32+CPL_UCI_PRESENT] <= uci_build;
      entry[32+CPL_UCI_COMPLETE] <= uci_build && uci_tag.complete;
      entry[47:40] <= job_code;
      entry[63:48] <= fields.slot;
      entry[79:64] <= 16'(cb_count[picked]);
      entry[95:80] <= rejected[picked] ? 16'd0 : 16'(passes[picked]);
      entry[103:96] <= rejected[picked] ? 8'd0 : 8'(iterations[picked]);
      entry[159:128] <= cfg.cycle[31:0];
    end

    if (build_state == B_ADDRESS) begin
      entry[32+CPL_PHASE] <= phase[build_ue];
      entry_addr <= cfg.cpl_base[build_ue] + ADDR_W'({cpl_idx[build_ue], 5'b00000});
    end
  end

  always_comb begin
    burst = '0;
    burst.addr = entry_addr;
    burst.tag = picked;
    burst.ue = build_ue;
    burst.slot = build_slot;
  end

  assign burst_valid = (build_state == B_SEND) && burst_pending;
  assign beat_valid = (build_state == B_SEND) && beat_pending;
  assign beat = '{data: entry, strb: '1, last: 1'b1};

  // Job end, for every job that was not rejected
  always_ff @(posedge clk) begin
    if (!rst_n) end_valid <= 1'b0;
    else end_valid <= (build_state == B_READ) && !rejected[picked] && !uci_retry;
  end

  always_ff @(posedge clk) begin
    if (build_state == B_READ) begin
      end_tag   <= picked;
      end_ue    <= fields.ue;
      end_harq  <= fields.harq;
      end_clean <= !cb_error_valid[picked];
    end
  end

  // Events and tag release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free.valid <= 1'b0;
      stat.ev_cpl_write_err <= 1'b0;
      stat.ev_result_write_err <= 1'b0;
      stat.ev_cb_pass <= 1'b0;
      stat.ev_cb_fail <= 1'b0;
      stat.ev_deadline_abort <= 1'b0;
      stat.ev_tb_pass <= 1'b0;
      stat.ev_tb_fail <= 1'b0;
      stat.ev_uci_incomplete <= 1'b0;
      uci_tag.clear_valid <= 1'b0;
    end else begin
      tag_free.valid <= cpl_retire;
      stat.ev_cpl_write_err <= cpl_retire && retire.err;
      stat.ev_result_write_err <= retire_valid && (retire.src != SRC_CPL) && retire.err;
      stat.ev_cb_pass <= record_valid && record.pass;
      stat.ev_cb_fail <= record_valid && !record.pass;
      stat.ev_deadline_abort <= record_valid && record.error == ERR_DEADLINE;
      stat.ev_tb_pass <= (build_state == B_ADDRESS) && !job_rejected && tb_pass;
      stat.ev_tb_fail <= (build_state == B_ADDRESS) && !job_rejected && !tb_pass;
      stat.ev_uci_incomplete <= (build_state == B_READ) && uci_build && uci_tag.drained && !uci_tag.complete;
      uci_tag.clear_valid <= (build_state == B_READ) && uci_build && uci_tag.drained;
    end
  end

  always_ff @(posedge clk) begin
    if (build_state == B_READ) uci_tag.clear_tag <= picked;
  end

  always_ff @(posedge clk) begin
    if (cpl_retire) begin
      tag_free.tag <= retire_tag;
      tag_free.ue <= retire_ue;
      stat.cpl_err_ue <= retire_ue;
      stat.cpl_err_slot <= retire.slot;
    end
  end

endmodule
