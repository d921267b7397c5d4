// Descriptor validation pipeline of the job queue.
// A descriptor enters with its UE snapshot and leaves four stages later with the
// error code of the first rule it breaks. The whole pipeline stalls as one, and the
// feeder leaves a gap after every descriptor, so two descriptors never sit in
// neighbouring stages. The deadline order check relies on that gap, because the
// decision of one descriptor must reach the per-UE table before the next one reads it.
// A job with a UCI record waits in stage 1 while a sequencer works through the UCI
// rules one add or compare a step, and the stages after it drain meanwhile.
module ly_jobq_check
  import ly_pkg::*;
  import ly_uci_pkg::uci_record_t;
(
    input logic clk,
    input logic rst_n,

    // Descriptor in
    input logic in_valid,
    input desc_t in_desc,
    input ue_snap_t in_snap,
    input logic [UE_W-1:0] in_ue,
    input logic [TAG_W-1:0] in_tag,
    input logic [15:0] in_slot,
    input logic in_read_err,
    input logic in_uci_read_err,

    // UCI record of the job that holds it, stable until that job's commit
    input uci_record_t record,

    // Global pipeline advance, and stage 1 held for the UCI rules
    input  logic advance,
    output logic hold,

    // Counter and horizon
    input logic [DEADLINE_W-1:0] cycle_low,
    input logic [DEADLINE_W-1:0] horizon,

    // Per-UE deadline table lookup, one cycle ahead of the decision
    output logic [UE_W-1:0] lookup_ue,
    input logic [DEADLINE_W-1:0] lookup_latest,
    input logic lookup_pending,

    // Decision as it leaves stage 4, for the per-UE tables
    output logic commit_valid,
    output logic commit_accept,
    output logic [UE_W-1:0] commit_ue,
    output logic [TAG_W-1:0] commit_tag,
    output logic [DEADLINE_W-1:0] commit_deadline,
    output logic commit_record,

    // Decision
    output logic out_valid,
    output job_t out_job,
    output err_e out_err
);

  localparam int unsigned WIDE_W = ADDR_W + 1;
  localparam int unsigned SB_EXT_W = C_W + NCB_W + 1;
  localparam int unsigned OUT_EXT_W = C_W + K_W - 3;

  typedef struct packed {
    logic [UE_W-1:0] ue;
    logic [TAG_W-1:0] tag;
    logic [15:0] slot;
    desc_t desc;
    ue_snap_t snap;
  } carry_t;

  // E must be a non-zero multiple of layers times Qm. The product is 2^a times
  // 1, 3 or 9, so we check the low a bits and the residue modulo 9 instead of
  // dividing.
  function automatic logic [3:0] mod9(input logic [E_W-1:0] value);
    logic [7:0] fold;
    logic [6:0] fold2;
    logic [3:0] residue;
    fold = 8'(value[5:0]) + 8'(value[11:6]) + 8'(value[15:12]);
    fold2 = 7'(fold[5:0]) + 7'(fold[7:6]);
    residue = 4'd0;
    for (int k = 0; k < 8; k++) begin
      if (7'(k * 9) <= fold2 && fold2 < 7'(k * 9 + 9)) residue = 4'(fold2 - 7'(k * 9));
    end
    return residue;
  endfunction

  function automatic logic e_bad(input logic [E_W-1:0] e, input logic [2:0] layers, input logic [3:0] qm);
    logic [2:0] twos;
    logic [1:0] threes;
    logic [E_W-1:0] low_mask;
    logic [3:0] residue;
    twos   = 3'd0;
    threes = 2'd0;
    case (layers)
      3'd2: twos = twos + 3'd1;
      3'd3: threes = threes + 2'd1;
      3'd4: twos = twos + 3'd2;
      default: ;
    endcase
    case (qm)
      4'd2: twos = twos + 3'd1;
      4'd4: twos = twos + 3'd2;
      4'd6: begin
        twos   = twos + 3'd1;
        threes = threes + 2'd1;
      end
      4'd8: twos = twos + 3'd3;
      default: ;
    endcase
    low_mask = (E_W'(1) << twos) - E_W'(1);
    residue  = mod9(e);
    return (e == '0) || ((e & low_mask) != '0) || (threes == 2'd1 && residue != 4'd0 && residue != 4'd3 && residue != 4'd6) ||
        (threes == 2'd2 && residue != 4'd0);
  endfunction

  // Stage 1 registers
  logic s1_valid;
  carry_t s1;
  logic s1_read_err;
  logic s1_uci_read_err;

  // Stage 2 registers
  logic s2_valid;
  carry_t s2;
  logic s2_read_err;
  logic s2_uci_read_err;
  logic s2_no_ulsch;
  logic s2_graph_bad;
  logic s2_size_bad;
  logic s2_rate_bad;
  logic s2_iter_bad;
  logic s2_sb_align_bad;
  logic s2_status_align_bad;
  logic [NCB_W-4:0] s2_stride_units;
  logic [K_W-4:0] s2_payload_bytes;
  logic [WIDE_W-1:0] s2_sb_start;

  // Stage 3 registers
  logic s3_valid;
  carry_t s3;
  logic [8:0] s3_flags;
  logic [WIDE_W-1:0] s3_sb_start;
  logic [SB_EXT_W-1:0] s3_sb_extent;
  logic [OUT_EXT_W-1:0] s3_out_extent;

  // Stage 4 registers
  logic s4_valid;
  carry_t s4;
  logic [8:0] s4_flags;
  logic [WIDE_W-1:0] s4_sb_end;
  logic [WIDE_W-1:0] s4_out_end;
  logic [WIDE_W-1:0] s4_status_end;
  logic [DEADLINE_W-1:0] s4_ahead;
  logic s4_before_latest;

  // Stage 1 rules
  logic [K_W:0] k_total;
  logic [K_W:0] k_sum;
  logic [NCB_W:0] ncb_max;
  logic [NCB_W:0] ncb_min;
  logic signed [K_W+1:0] payload_bits;
  logic multi_cb;
  logic use_first;
  logic use_rest;
  logic qm_ok;
  logic layers_ok;
  logic graph_bad;
  logic size_bad;
  logic rate_bad;

  always_comb begin
    k_total = s1.desc.bg2 ? (K_W + 1)'(s1.desc.zc) * (K_W + 1)'(BG2_INFO_COLS) : (K_W + 1)'(s1.desc.zc) * (K_W + 1)'(BG1_INFO_COLS);
    k_sum = (K_W + 1)'(s1.desc.kp) + (K_W + 1)'(s1.desc.filler);
    ncb_max = s1.desc.bg2 ? (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(50) : (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(66);
    ncb_min = s1.desc.bg2 ? (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(BG2_INFO_COLS + 2) : (NCB_W + 1)'(s1.desc.zc) * (NCB_W + 1)'(BG1_INFO_COLS + 2);
    multi_cb = s1.desc.c > C_W'(1);
    payload_bits = $signed({2'b00, s1.desc.kp}) - (multi_cb ? (K_W + 2)'(24) : '0);
    use_first = s1.desc.c_first != '0;
    use_rest = s1.desc.c_first < s1.desc.c;
    qm_ok = (s1.desc.qm == 4'd1) || (s1.desc.qm == 4'd2) || (s1.desc.qm == 4'd4) || (s1.desc.qm == 4'd6) || (s1.desc.qm == 4'd8);
    layers_ok = (s1.desc.layers >= 3'd1) && (s1.desc.layers <= 3'd4);

    graph_bad = !zc_legal(s1.desc.zc) || (k_sum != k_total) || ((K_W + 1)'(s1.desc.kp) < ((K_W + 1)'(s1.desc.zc) << 1));
    size_bad = (s1.desc.c == '0) || (s1.desc.c > C_W'(C_MAX)) || (s1.desc.c_first > s1.desc.c) || (payload_bits <= 0) ||
        (payload_bits[2:0] != 3'd0) || (multi_cb && !s1.desc.tbcrc24);
    rate_bad = !qm_ok || !layers_ok || ((NCB_W + 1)'(s1.desc.ncb) > ncb_max) || ((NCB_W + 1)'(s1.desc.ncb) < ncb_min) ||
        (use_first && e_bad(s1.desc.e_first, s1.desc.layers, s1.desc.qm)) || (use_rest && e_bad(s1.desc.e_rest, s1.desc.layers, s1.desc.qm));
  end

  // UCI rules
  //
  // The sequencer starts when a job with a record is captured and holds it in
  // stage 1 until its last step. Steps 0 to 13 walk the symbols and sum the
  // data REs of the grid and of each hop, steps 0 to 2 also add up the
  // record's counts, and the products of the UL-SCH and output rules are then
  // formed by shift and add, one bit of the multiplier a step. The products
  // hold 152 blocks of the largest E. The fit conditions run beside the
  // products from step 14, one add or compare deep a step, and are done by
  // step 22.
  localparam int unsigned SYMBOLS = ly_uci_pkg::SYMBOLS_MAX;
  localparam int unsigned SYMBOL_W = ly_uci_pkg::SYMBOL_W;
  localparam int unsigned RE_W = ly_uci_pkg::RE_W;
  localparam int unsigned COUNT_W = ly_uci_pkg::COUNT_W;
  localparam int unsigned GRID_W = 16;
  localparam int unsigned OUTPUT_RES_W = COUNT_W + 3;
  localparam int unsigned PRODUCT_W = 24;
  localparam int unsigned MUL_STEPS = C_W;
  localparam int unsigned STEP_FIT = SYMBOLS;
  localparam int unsigned STEP_FIT_DONE = STEP_FIT + 8;
  localparam int unsigned FIT_W = COUNT_W + 4;
  localparam int unsigned STEP_SUM = STEP_FIT + 1 + MUL_STEPS;
  localparam int unsigned STEP_LAST = STEP_SUM + 1;
  localparam int unsigned STEP_W = $clog2(STEP_LAST + 1);
  localparam logic [RE_W-1:0] RE_LIMIT = RE_W'(3276);

  logic uci_start;
  logic uci_busy;
  logic [STEP_W-1:0] uci_step;

  // Symbol sums
  logic [SYMBOL_W-1:0] symbol;
  logic [RE_W-1:0] symbol_res;
  logic symbol_dmrs;
  logic symbol_in_grid;
  logic symbol_hop;
  logic [GRID_W-1:0] grid_res;
  logic [1:0][GRID_W-1:0] capable_res;
  logic [1:0][GRID_W-1:0] capable_from_l1;
  logic [1:0] dmrs_seen;
  logic l1_seen;
  logic lcsi_seen;
  logic data_res_over;

  // Record counts
  logic counts_bad;
  logic [1:0][COUNT_W:0] csi_both;
  logic [1:0][COUNT_W-1:0] ack_res;
  logic [1:0][COUNT_W+1:0] csi_taken;
  logic [1:0][COUNT_W+1:0] output_hop;
  logic [GRID_W-1:0] taken_res;
  logic [OUTPUT_RES_W-1:0] output_res;
  logic [7:0] q;
  logic [C_W-1:0] c_rest;

  // Products
  logic [7:0] q_bits;
  logic [C_W-1:0] first_bits;
  logic [C_W-1:0] rest_bits;
  logic [PRODUCT_W-1:0] ulsch_term;
  logic [PRODUCT_W-1:0] output_term;
  logic [PRODUCT_W-1:0] first_term;
  logic [PRODUCT_W-1:0] rest_term;
  logic [PRODUCT_W-1:0] ulsch_product;
  logic [PRODUCT_W-1:0] output_product;
  logic [PRODUCT_W-1:0] first_product;
  logic [PRODUCT_W-1:0] rest_product;
  logic [PRODUCT_W:0] e_sum;
  logic [WIDE_W-1:0] output_end;
  logic output_below;

  // Fit conditions, in signed sums wide enough for every difference. U(a, b)
  // counts the capable REs of symbols a to b - 1, l1_h starts class R in hop
  // h and s1 starts hop 1. The conditions on CSI1_0 and CSI2_0 against U(0)
  // are left out, because a count that breaks one of them spills more into
  // hop 1 than hop 1 has room for, and breaks the hop-1 condition as well.
  typedef logic signed [FIT_W-1:0] fit_t;

  function automatic fit_t positive_part(input fit_t value);
    return value[FIT_W-1] ? fit_t'(0) : value;
  endfunction

  fit_t u_from_l1_0;
  fit_t u_from_l1_0_to_l1_1;
  fit_t hop1_before_l1;
  fit_t r_all;
  fit_t r_in0;
  fit_t r_in1;
  fit_t r_over;
  fit_t r1_need;
  fit_t csi1_room0;
  fit_t csi1_over;
  fit_t csi1_in0;
  fit_t csi1_in1;
  fit_t r_room1;
  fit_t other_in0;
  fit_t other_in1;
  fit_t csi2_room0;
  fit_t csi2_room1;
  fit_t csi2_over;
  fit_t csi2_hop1_need;
  logic [5:0] fit_fails;

  // Results, held until the job's decision
  logic uci_range_bad;
  logic uci_fit_bad;
  logic uci_ulsch_bad;
  logic uci_out_bad;

  assign uci_start = in_valid && advance && !hold && in_desc.uci && !in_read_err && !in_uci_read_err;
  assign hold = uci_busy;

  always_comb begin
    symbol = SYMBOL_W'(uci_step);
    symbol_res = ly_uci_pkg::data_res_of(record, symbol);
    symbol_dmrs = ly_uci_pkg::dmrs_of(record, symbol);
    symbol_in_grid = symbol < record.symbols;
    symbol_hop = record.hopping && (symbol >= (record.symbols >> 1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) uci_busy <= 1'b0;
    else if (uci_start) uci_busy <= 1'b1;
    else if (uci_step == STEP_W'(STEP_LAST)) uci_busy <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (uci_start) begin
      uci_step <= '0;
      grid_res <= '0;
      capable_res <= '0;
      capable_from_l1 <= '0;
      dmrs_seen <= '0;
      l1_seen <= 1'b0;
      lcsi_seen <= 1'b0;
      data_res_over <= 1'b0;
    end else if (uci_busy) begin
      uci_step <= uci_step + 1'b1;

      // Symbol walk. A symbol counts towards l1 once its hop has had a DMRS
      // symbol, which is the find-first of l1 without forming its index.
      if (uci_step < STEP_W'(STEP_FIT) && symbol_in_grid) begin
        grid_res <= grid_res + GRID_W'(symbol_res);
        if (symbol_res > RE_LIMIT) data_res_over <= 1'b1;
        if (!symbol_dmrs && !symbol_hop) lcsi_seen <= 1'b1;
        if (!symbol_dmrs && !symbol_hop && dmrs_seen[0]) l1_seen <= 1'b1;
        for (int h = 0; h < 2; h++) begin
          if (symbol_hop == h[0]) begin
            if (symbol_dmrs) begin
              dmrs_seen[h] <= 1'b1;
            end else begin
              capable_res[h] <= capable_res[h] + GRID_W'(symbol_res);
              if (dmrs_seen[h]) capable_from_l1[h] <= capable_from_l1[h] + GRID_W'(symbol_res);
            end
          end
        end
      end

      // Count sums
      if (uci_step == STEP_W'(0)) begin
        counts_bad <= (record.symbols == '0) || (record.symbols > SYMBOL_W'(SYMBOLS)) || (record.hopping && record.symbols < SYMBOL_W'(2)) ||
            (!record.hopping && (record.reserved[1] != '0 || record.ack[1] != '0 || record.csi1[1] != '0 || record.csi2[1] != '0)) ||
            (!record.ack_small && (record.ack[0] != '0 || record.ack[1] != '0));
        for (int h = 0; h < 2; h++) begin
          csi_both[h] <= {1'b0, record.csi1[h]} + {1'b0, record.csi2[h]};
          ack_res[h] <= record.ack_small ? record.ack[h] : record.reserved[h];
        end
        q <= 8'(s1.desc.layers) * 8'(s1.desc.qm);
        c_rest <= s1.desc.c - s1.desc.c_first;
      end
      if (uci_step == STEP_W'(1)) begin
        for (int h = 0; h < 2; h++) begin
          csi_taken[h]  <= {1'b0, csi_both[h]} + (record.ack_small ? '0 : (COUNT_W + 2)'(record.reserved[h]));
          output_hop[h] <= {1'b0, csi_both[h]} + (COUNT_W + 2)'(ack_res[h]);
        end
      end
      if (uci_step == STEP_W'(2)) begin
        // The UCI REs taken from the UL-SCH fit in the grid's width whenever
        // the fit rule holds, and that rule comes first
        taken_res  <= GRID_W'(csi_taken[0]) + GRID_W'(csi_taken[1]);
        output_res <= OUTPUT_RES_W'(output_hop[0]) + OUTPUT_RES_W'(output_hop[1]);
      end

      // The multipliers loaded
      if (uci_step == STEP_W'(STEP_FIT)) begin
        ulsch_term <= PRODUCT_W'(grid_res - taken_res);
        output_term <= PRODUCT_W'(output_res);
        first_term <= PRODUCT_W'(s1.desc.e_first);
        rest_term <= PRODUCT_W'(s1.desc.e_rest);
        q_bits <= q;
        first_bits <= s1.desc.c_first;
        rest_bits <= c_rest;
        ulsch_product <= '0;
        output_product <= '0;
        first_product <= '0;
        rest_product <= '0;
      end

      // Fit step 0: whole sums. A hop without l1 has l1 = N, so U(l1_0) and
      // U(l1_0, l1_1) are zero without l1 in hop 0, and U(l1_0, l1_1) runs to
      // the grid's end without l1 in hop 1. Without hopping every hop-1 sum
      // and count is zero, and the conditions reduce to the one-hop rule.
      if (uci_step == STEP_W'(STEP_FIT)) begin
        u_from_l1_0 <= l1_seen ? fit_t'(capable_from_l1[0]) + fit_t'(capable_res[1]) : fit_t'(0);
        hop1_before_l1 <= fit_t'(capable_res[1]) - fit_t'(capable_from_l1[1]);
        r_all <= fit_t'(record.reserved[0]) + fit_t'(record.reserved[1]);
        r_in0 <= (record.reserved[0] < capable_from_l1[0]) ? fit_t'(record.reserved[0]) : fit_t'(capable_from_l1[0]);
        fit_fails[0] <= record.ack_small && ((record.ack[0] > record.reserved[0]) || (record.ack[1] > record.reserved[1]));
        fit_fails[1] <= !lcsi_seen && ((record.csi1[0] != '0) || (record.csi2[0] != '0));
      end

      // Fit step 1: class R in hop 0, and the room of CSI part 1 in hop 0
      if (uci_step == STEP_W'(STEP_FIT + 1)) begin
        fit_fails[2] <= fit_t'(record.reserved[0]) > u_from_l1_0;
        u_from_l1_0_to_l1_1 <= l1_seen ? fit_t'(capable_from_l1[0]) + hop1_before_l1 : fit_t'(0);
        r_in1 <= r_all - r_in0;
        csi1_room0 <= fit_t'(capable_res[0]) - r_in0;
      end

      // Fit step 2: class R past l1_1, CSI part 1 in hop 0
      if (uci_step == STEP_W'(STEP_FIT + 2)) begin
        r_over <= fit_t'(record.reserved[0]) - u_from_l1_0_to_l1_1;
        csi1_over <= fit_t'(record.csi1[0]) - csi1_room0;
        csi1_in0 <= (fit_t'(record.csi1[0]) < csi1_room0) ? fit_t'(record.csi1[0]) : csi1_room0;
        r_room1 <= fit_t'(capable_res[1]) - r_in1;
      end

      // Fit step 3: what each class holds in hop 1
      if (uci_step == STEP_W'(STEP_FIT + 3)) begin
        r1_need <= fit_t'(record.reserved[1]) + positive_part(r_over);
        csi1_in1 <= fit_t'(record.csi1[1]) + positive_part(csi1_over);
        other_in0 <= csi1_in0 + (record.ack_small ? fit_t'(0) : r_in0);
      end

      // Fit step 4: class R in hop 1, CSI part 1 in hop 1
      if (uci_step == STEP_W'(STEP_FIT + 4)) begin
        fit_fails[3] <= r1_need > fit_t'(capable_from_l1[1]);
        fit_fails[4] <= csi1_in1 > r_room1;
        other_in1 <= csi1_in1 + (record.ack_small ? fit_t'(0) : r_in1);
        csi2_room0 <= fit_t'(capable_res[0]) - other_in0;
      end

      // Fit steps 5 to 7: CSI part 2 in hop 1
      if (uci_step == STEP_W'(STEP_FIT + 5)) begin
        csi2_over  <= fit_t'(record.csi2[0]) - csi2_room0;
        csi2_room1 <= fit_t'(capable_res[1]) - other_in1;
      end
      if (uci_step == STEP_W'(STEP_FIT + 6)) csi2_hop1_need <= fit_t'(record.csi2[1]) + positive_part(csi2_over);
      if (uci_step == STEP_W'(STEP_FIT + 7)) fit_fails[5] <= csi2_hop1_need > csi2_room1;
      if (uci_step == STEP_W'(STEP_FIT_DONE)) uci_fit_bad <= fit_fails != '0;

      // Shift and add
      if (uci_step > STEP_W'(STEP_FIT) && uci_step < STEP_W'(STEP_SUM)) begin
        if (q_bits[0]) ulsch_product <= ulsch_product + ulsch_term;
        if (q_bits[0]) output_product <= output_product + output_term;
        if (first_bits[0]) first_product <= first_product + first_term;
        if (rest_bits[0]) rest_product <= rest_product + rest_term;
        q_bits <= q_bits >> 1;
        first_bits <= first_bits >> 1;
        rest_bits <= rest_bits >> 1;
        ulsch_term <= ulsch_term << 1;
        output_term <= output_term << 1;
        first_term <= first_term << 1;
        rest_term <= rest_term << 1;
      end

      // UL-SCH sum and output extent
      if (uci_step == STEP_W'(STEP_SUM)) begin
        e_sum <= {1'b0, first_product} + {1'b0, rest_product};
        output_end <= {1'b0, record.out_addr} + WIDE_W'(output_product);
        output_below <= record.out_addr < s1.snap.res_base;
      end
      if (uci_step == STEP_W'(STEP_LAST)) begin
        uci_range_bad <= counts_bad || data_res_over;
        uci_ulsch_bad <= {1'b0, ulsch_product} != e_sum;
        uci_out_bad   <= (record.out_addr[4:0] != 5'd0) || output_below || (output_end > {1'b0, s1.snap.res_limit});
      end
    end
  end

  // Stage 4 rules
  logic sb_bad;
  logic result_bad;
  logic deadline_bad;
  err_e decision;

  always_comb begin
    sb_bad = s4_flags[4] || (s4_sb_end > {1'b0, s4.snap.sb_limit});
    result_bad = s4_flags[5] || ({1'b0, s4.desc.out_addr} < {1'b0, s4.snap.res_base}) || (s4_out_end > {1'b0, s4.snap.res_limit}) ||
        ({1'b0, s4.desc.status_addr} < {1'b0, s4.snap.res_base}) || (s4_status_end > {1'b0, s4.snap.res_limit});
    deadline_bad = ($signed(s4_ahead) <= 0) || (s4_ahead > horizon) || s4_before_latest;

    if (s4_flags[0]) decision = ERR_DESC_READ;
    else if (s4_flags[7]) decision = ERR_UCI_READ;
    else if (s4_flags[8]) decision = ERR_NO_ULSCH;
    else if (s4_flags[1]) decision = ERR_GRAPH;
    else if (s4_flags[2]) decision = ERR_SIZE;
    else if (s4_flags[3]) decision = ERR_RATE;
    else if (s4_flags[6]) decision = ERR_ITER;
    else if (sb_bad) decision = ERR_SB_RANGE;
    else if (result_bad) decision = ERR_RESULT_RANGE;
    else if (deadline_bad) decision = ERR_DEADLINE_RANGE;
    else if (s4.desc.uci && uci_range_bad) decision = ERR_UCI_RANGE;
    else if (s4.desc.uci && uci_fit_bad) decision = ERR_UCI_FIT;
    else if (s4.desc.uci && uci_ulsch_bad) decision = ERR_UCI_ULSCH;
    else if (s4.desc.uci && uci_out_bad) decision = ERR_UCI_OUT_RANGE;
    else decision = ERR_NONE;
  end

  assign lookup_ue = s3.ue;
  assign commit_valid = s4_valid && advance;
  assign commit_accept = (decision == ERR_NONE);
  assign commit_ue = s4.ue;
  assign commit_tag = s4.tag;
  assign commit_deadline = s4.desc.deadline;
  assign commit_record = s4.desc.uci && !s4_flags[0];

  // Pipeline valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else if (advance) begin
      if (!hold) s1_valid <= in_valid;
      s2_valid  <= s1_valid && !hold;
      s3_valid  <= s2_valid;
      s4_valid  <= s3_valid;
      out_valid <= s4_valid;
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (advance) begin
      // Capture
      if (!hold) begin
        s1.ue <= in_ue;
        s1.tag <= in_tag;
        s1.slot <= in_slot;
        s1.desc <= in_desc;
        s1.snap <= in_snap;
        s1_read_err <= in_read_err;
        s1_uci_read_err <= in_uci_read_err;
      end

      // Field rules
      s2 <= s1;
      s2_read_err <= s1_read_err;
      s2_uci_read_err <= s1.desc.uci && s1_uci_read_err;
      s2_no_ulsch <= s1.desc.uci && (s1.desc.c == '0);
      s2_graph_bad <= graph_bad;
      s2_size_bad <= size_bad;
      s2_rate_bad <= rate_bad;
      s2_iter_bad <= (s1.desc.iter_cap == '0);
      s2_sb_align_bad <= (s1.desc.sb_offset[4:0] != 5'd0);
      s2_status_align_bad <= (s1.desc.status_addr[2:0] != 3'd0);
      // Stride in beats, of 32 positions in the 8-bit format and 64 in the 4-bit one
      if (s1.snap.sb_format == SB_FORMAT_4) s2_stride_units <= (NCB_W - 3)'(((NCB_W + 1)'(s1.desc.ncb) + (NCB_W + 1)'(63)) >> 6);
      else s2_stride_units <= (NCB_W - 3)'(((NCB_W + 1)'(s1.desc.ncb) + (NCB_W + 1)'(31)) >> 5);
      s2_payload_bytes <= (K_W - 3)'(payload_bits >>> 3);
      s2_sb_start <= {1'b0, s1.snap.sb_base} + WIDE_W'(s1.desc.sb_offset);

      // Extents
      s3 <= s2;
      s3_flags <= {
        s2_no_ulsch, s2_uci_read_err, s2_iter_bad, s2_status_align_bad, s2_sb_align_bad, s2_rate_bad, s2_size_bad, s2_graph_bad, s2_read_err
      };
      s3_sb_start <= s2_sb_start;
      s3_sb_extent <= SB_EXT_W'(s2.desc.c) * SB_EXT_W'(s2_stride_units) << 5;
      s3_out_extent <= OUT_EXT_W'(s2.desc.c) * OUT_EXT_W'(s2_payload_bytes);

      // Window ends and deadline distances
      s4 <= s3;
      s4_flags <= s3_flags;
      s4_sb_end <= s3_sb_start + WIDE_W'(s3_sb_extent);
      s4_out_end <= {1'b0, s3.desc.out_addr} + WIDE_W'(s3_out_extent);
      s4_status_end <= {1'b0, s3.desc.status_addr} + WIDE_W'({s3.desc.c, 3'b000});
      s4_ahead <= s3.desc.deadline - cycle_low;
      s4_before_latest <= lookup_pending && ($signed(s3.desc.deadline - lookup_latest) < 0);

      // Decision
      out_job.tag <= s4.tag;
      out_job.ue <= s4.ue;
      out_job.slot <= s4.slot;
      out_job.desc <= s4.desc;
      out_job.snap <= s4.snap;
      out_err <= decision;
    end
  end

endmodule
