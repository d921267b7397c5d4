// Symbol planner of the UCI walker. From the record and each class's REs still
// to place, we work out every symbol's count m and step d of the four classes
// in the standard's order (NR Multiplexing and channel coding, section 6.2.7).
// Each class places its hop-0 count from its start symbol in hop 0 and its
// hop-1 count from its start symbol in hop 1, and neither stops at the hop's
// end, so in one symbol the hop-1 count takes its REs from those the hop-0
// count left. The class totals are a chain of minimums over two cycles, then
// eight shift-subtract dividers give the steps two quotient bits a cycle, so a
// symbol takes ten cycles. Plans wait in a two-entry queue, which a stop
// empties and a start empties before planning again from the symbol and
// counts it is given.
module ly_uci_plan
  import ly_uci_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    // The output address is not the planner's
    /* verilator lint_off UNUSEDSIGNAL */
    input uci_record_t record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic start_hop,
    input logic [SYMBOL_W-1:0] start_symbol,
    input logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] start_remaining,
    output logic plan_valid,
    input logic plan_ready,
    output uci_plan_t plan
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DIVIDE_BITS = 2;
  localparam int unsigned DIVIDE_CYCLES = RE_W / DIVIDE_BITS;
  localparam int unsigned DIVIDE_COUNT_W = $clog2(DIVIDE_CYCLES);

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_BOUNDS,
    PLAN_SYMBOL,
    PLAN_TAKE,
    PLAN_DIVIDE,
    PLAN_FINISH,
    PLAN_PUSH
  } plan_state_e;

  plan_state_e state;

  // Walk position and the counts still to place
  logic hop;
  logic [SYMBOL_W-1:0] symbol;
  logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] remaining;

  // Hop bounds, l(1) and l(CSI) of each hop
  logic [SYMBOL_W-1:0] hop_split;
  logic [HOPS-1:0][SYMBOL_W-1:0] first_l1;
  logic [HOPS-1:0] has_l1;
  logic [HOPS-1:0][SYMBOL_W-1:0] first_csi;
  logic [HOPS-1:0] has_csi;
  logic [SYMBOLS_MAX-1:0] data_mask;
  logic [SYMBOL_W-1:0] bound_split;
  logic [HOPS-1:0][SYMBOL_W-1:0] bound_l1;
  logic [HOPS-1:0] bound_has_l1;
  logic [HOPS-1:0][SYMBOL_W-1:0] bound_csi;
  logic [HOPS-1:0] bound_has_csi;
  logic [SYMBOLS_MAX-1:0] bound_data;

  // Symbol being planned. A count that has not reached its start symbol yet
  // is live as zero.
  logic [RE_W-1:0] symbol_res;
  logic symbol_capable;
  logic [HOPS-1:0] symbol_after_l1;
  logic [HOPS-1:0] symbol_after_csi;
  logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] symbol_live;
  logic [CLASSES-1:0][COUNT_W:0] symbol_sum;
  logic [RE_W-1:0] data_res;
  logic csi_open;
  logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] live;
  logic [CLASSES-1:0][COUNT_W:0] live_sum;
  logic [CLASSES-1:0][RE_W-1:0] avail;
  logic [CLASSES-1:0][RE_W-1:0] total;
  logic [RE_W-1:0] avail_r;
  logic [RE_W-1:0] avail_csi1;
  logic [RE_W-1:0] avail_csi2;
  logic [RE_W-1:0] avail_ack;
  logic [RE_W-1:0] total_csi1;
  logic [CLASSES-1:0][RE_W-1:0] class_avail;
  logic [CLASSES-1:0][RE_W-1:0] second_avail;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] count;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] count_avail;

  // Dividers, one for each count
  logic [DIVIDE_COUNT_W-1:0] divide_cycle;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] numerator;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] divisor;
  logic [CLASSES-1:0][HOPS-1:0][RE_W:0] partial;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] quotient;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] numerator_next;
  logic [CLASSES-1:0][HOPS-1:0][RE_W:0] partial_next;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] quotient_next;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] step;
  logic [CLASSES-1:0][HOPS-1:0][RE_W-1:0] span;

  // Next symbol
  logic [SYMBOL_W-1:0] symbol_next;
  logic hop_turns;
  logic plan_done;

  // Only the checker reads what the grid leaves unplaced
  /* verilator lint_off UNUSEDSIGNAL */
  logic grid_done;
  logic [CLASSES-1:0][HOPS-1:0][COUNT_W-1:0] leftover;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue
  uci_plan_t entry;
  uci_plan_t store[QUEUE_DEPTH];
  logic write_ptr;
  logic read_ptr;
  logic [LEVEL_W-1:0] level;
  logic push;
  logic pop;

  function automatic logic [RE_W-1:0] smaller(input logic [COUNT_W:0] left, input logic [RE_W-1:0] room);
    return (left < (COUNT_W + 1)'(room)) ? left[RE_W-1:0] : room;
  endfunction

  // A step below SHORT_STEP repeats within the first multiple of it that
  // reaches SHORT_STEP, so the walker's index wraps at most once a chunk. The
  // period and the pattern of multiples of each short step are constants, and
  // the step only selects them, which keeps an adder chain off the path from
  // the step into the plan queue.
  function automatic logic [RANK_W:0] short_period(input logic [RANK_W:0] step_value);
    logic [RANK_W:0] period;
    period = step_value;
    while (period < (RANK_W + 1)'(SHORT_STEP)) period = period + step_value;
    return period;
  endfunction

  function automatic logic [PATTERN_W-1:0] short_pattern(input int unsigned step_value);
    logic [PATTERN_W-1:0] pattern;
    pattern = '0;
    for (int u = 0; u < PATTERN_W; u = u + step_value) pattern[u] = 1'b1;
    return pattern;
  endfunction

  function automatic logic [RE_W-1:0] period_of(input logic [RE_W-1:0] step_in);
    logic [RE_W-1:0] period;
    period = step_in;
    for (int s = 1; s < SHORT_STEP; s++) begin
      if (step_in == RE_W'(s)) period = RE_W'(short_period((RANK_W + 1)'(s)));
    end
    return period;
  endfunction

  function automatic logic [PATTERN_W-1:0] pattern_of(input logic [RE_W-1:0] step_in);
    logic [PATTERN_W-1:0] pattern;
    pattern = PATTERN_W'(1);
    for (int s = 1; s < SHORT_STEP; s++) begin
      if (step_in == RE_W'(s)) pattern = short_pattern(s);
    end
    return pattern;
  endfunction

  // Hop bounds
  always_comb begin
    logic in_hop;
    logic dmrs_seen;
    logic [SYMBOL_W-1:0] hop_begin;
    logic [SYMBOL_W-1:0] hop_end;
    bound_split = record.hopping ? (record.symbols >> 1) : record.symbols;
    for (int h = 0; h < HOPS; h++) begin
      hop_begin = (h == 0) ? '0 : bound_split;
      hop_end = (h == 0) ? bound_split : record.symbols;
      bound_l1[h] = '0;
      bound_has_l1[h] = 1'b0;
      bound_csi[h] = '0;
      bound_has_csi[h] = 1'b0;
      dmrs_seen = 1'b0;
      for (int l = 0; l < SYMBOLS_MAX; l++) begin
        in_hop = (SYMBOL_W'(l) >= hop_begin) && (SYMBOL_W'(l) < hop_end);
        if (in_hop && !record.dmrs[l] && !bound_has_csi[h]) begin
          bound_csi[h] = SYMBOL_W'(l);
          bound_has_csi[h] = 1'b1;
        end
        if (in_hop && !record.dmrs[l] && dmrs_seen && !bound_has_l1[h]) begin
          bound_l1[h] = SYMBOL_W'(l);
          bound_has_l1[h] = 1'b1;
        end
        if (in_hop && record.dmrs[l]) dmrs_seen = 1'b1;
      end
    end
    for (int l = 0; l < SYMBOLS_MAX; l++) begin
      bound_data[l] = (SYMBOL_W'(l) < record.symbols) && (record.data_res[l] != '0);
    end
  end

  // Counts live in the symbol and their sums
  assign symbol_res = data_res_of(record, symbol);
  assign symbol_capable = !dmrs_of(record, symbol);

  always_comb begin
    for (int h = 0; h < HOPS; h++) begin
      symbol_after_l1[h] = has_l1[h] && (symbol >= first_l1[h]);
      symbol_after_csi[h] = has_csi[h] && (symbol >= first_csi[h]);
      symbol_live[CLASS_R][h] = symbol_after_l1[h] ? remaining[CLASS_R][h] : '0;
      symbol_live[CLASS_CSI1][h] = symbol_after_csi[h] ? remaining[CLASS_CSI1][h] : '0;
      symbol_live[CLASS_CSI2][h] = symbol_after_csi[h] ? remaining[CLASS_CSI2][h] : '0;
      symbol_live[CLASS_ACK][h] = (record.ack_small && symbol_after_l1[h]) ? remaining[CLASS_ACK][h] : '0;
    end
    for (int c = 0; c < CLASSES; c++) symbol_sum[c] = {1'b0, symbol_live[c][0]} + {1'b0, symbol_live[c][1]};
  end

  assign avail_r = (symbol_capable && (symbol_after_l1 != '0)) ? symbol_res : '0;

  // Class totals after class R
  assign avail_csi1 = csi_open ? data_res - total[CLASS_R] : '0;
  assign total_csi1 = smaller(live_sum[CLASS_CSI1], avail_csi1);
  assign avail_csi2 = csi_open ? data_res - (record.ack_small ? '0 : total[CLASS_R]) - total_csi1 : '0;
  assign avail_ack = record.ack_small ? total[CLASS_R] : '0;

  // The hop-1 count's REs are those the hop-0 count left
  always_comb begin
    class_avail[CLASS_R] = avail[CLASS_R];
    class_avail[CLASS_CSI1] = avail_csi1;
    class_avail[CLASS_CSI2] = avail_csi2;
    class_avail[CLASS_ACK] = avail_ack;
    for (int c = 0; c < CLASSES; c++) begin
      second_avail[c] = (live[c][0] >= COUNT_W'(class_avail[c])) ? '0 : class_avail[c] - live[c][0][RE_W-1:0];
    end
  end

  // Two quotient bits a cycle
  always_comb begin
    logic [RE_W:0] trial;
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) begin
        partial_next[c][h]   = partial[c][h];
        numerator_next[c][h] = numerator[c][h];
        quotient_next[c][h]  = quotient[c][h];
        for (int b = 0; b < DIVIDE_BITS; b++) begin
          trial = {partial_next[c][h][RE_W-1:0], numerator_next[c][h][RE_W-1]};
          numerator_next[c][h] = numerator_next[c][h] << 1;
          if (trial >= {1'b0, divisor[c][h]}) begin
            partial_next[c][h]  = trial - {1'b0, divisor[c][h]};
            quotient_next[c][h] = {quotient_next[c][h][RE_W-2:0], 1'b1};
          end else begin
            partial_next[c][h]  = trial;
            quotient_next[c][h] = {quotient_next[c][h][RE_W-2:0], 1'b0};
          end
        end
      end
    end
  end

  // Next symbol
  assign symbol_next = symbol + 1'b1;
  assign hop_turns   = record.hopping && !hop && (symbol_next == hop_split);
  assign plan_done   = (symbol_next >= record.symbols);

  // A count is left unplaced at the grid's end only on a record that
  // validation should have rejected
  assign grid_done   = plan_done && (((state == PLAN_PUSH) && push) || ((state == PLAN_SYMBOL) && (symbol < record.symbols) && (symbol_res == '0)));
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) leftover[c][h] = remaining[c][h] - ((state == PLAN_PUSH) ? COUNT_W'(count[c][h]) : '0);
    end
  end

  // Entry
  always_comb begin
    entry = '0;
    for (int c = 0; c < CLASSES; c++) begin
      for (int h = 0; h < HOPS; h++) begin
        entry.classes[c][h].remaining = remaining[c][h];
        entry.classes[c][h].count = count[c][h];
        entry.classes[c][h].step = step[c][h];
        entry.classes[c][h].span = span[c][h];
        entry.classes[c][h].period = period_of(step[c][h]);
        entry.classes[c][h].pattern = pattern_of(step[c][h]);
        entry.classes[c][h].short_step = (step[c][h] < RE_W'(SHORT_STEP));
      end
    end
    entry.data_res = data_res;
    entry.symbol = symbol;
    entry.hop = hop;
    entry.last = ((data_mask >> symbol_next) == '0) || plan_done;
  end

  // Plan state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PLAN_IDLE;
      hop <= 1'b0;
      symbol <= '0;
      remaining <= '0;
      divide_cycle <= '0;
    end else if (stop) begin
      state <= PLAN_IDLE;
    end else if (start) begin
      state <= PLAN_BOUNDS;
      hop <= start_hop;
      symbol <= start_symbol;
      remaining <= start_remaining;
    end else begin
      case (state)
        PLAN_BOUNDS: begin
          state <= PLAN_SYMBOL;
        end
        PLAN_SYMBOL: begin
          if (symbol >= record.symbols) begin
            state <= PLAN_IDLE;
          end else if (symbol_res == '0) begin
            // A symbol without data REs gives no plan, but it can end a hop
            symbol <= symbol_next;
            if (hop_turns) hop <= 1'b1;
          end else begin
            state <= PLAN_TAKE;
          end
        end
        PLAN_TAKE: begin
          state <= PLAN_DIVIDE;
          divide_cycle <= '0;
        end
        PLAN_DIVIDE: begin
          divide_cycle <= divide_cycle + 1'b1;
          if (divide_cycle == DIVIDE_COUNT_W'(DIVIDE_CYCLES - 1)) state <= PLAN_FINISH;
        end
        PLAN_FINISH: begin
          state <= PLAN_PUSH;
        end
        PLAN_PUSH: begin
          if (push) begin
            symbol <= symbol_next;
            state  <= plan_done ? PLAN_IDLE : PLAN_SYMBOL;
            if (hop_turns) hop <= 1'b1;
            for (int c = 0; c < CLASSES; c++) begin
              for (int h = 0; h < HOPS; h++) remaining[c][h] <= remaining[c][h] - COUNT_W'(count[c][h]);
            end
          end
        end
        default: begin
          state <= PLAN_IDLE;
        end
      endcase
    end
  end

  // Bounds, counts and dividers need no reset: the state machine loads each
  // before its first use
  always_ff @(posedge clk) begin
    if (state == PLAN_BOUNDS) begin
      hop_split <= bound_split;
      first_l1 <= bound_l1;
      has_l1 <= bound_has_l1;
      first_csi <= bound_csi;
      has_csi <= bound_has_csi;
      data_mask <= bound_data;
    end
    if (state == PLAN_SYMBOL) begin
      data_res <= symbol_res;
      csi_open <= symbol_capable && (symbol_after_csi != '0);
      live <= symbol_live;
      live_sum <= symbol_sum;
      avail[CLASS_R] <= avail_r;
      total[CLASS_R] <= smaller(symbol_sum[CLASS_R], avail_r);
    end
    if (state == PLAN_TAKE) begin
      avail[CLASS_CSI1] <= avail_csi1;
      avail[CLASS_CSI2] <= avail_csi2;
      avail[CLASS_ACK]  <= avail_ack;
      total[CLASS_CSI1] <= total_csi1;
      total[CLASS_CSI2] <= smaller(live_sum[CLASS_CSI2], avail_csi2);
      total[CLASS_ACK]  <= smaller(live_sum[CLASS_ACK], avail_ack);
      for (int c = 0; c < CLASSES; c++) begin
        for (int h = 0; h < HOPS; h++) begin
          partial[c][h]  <= '0;
          quotient[c][h] <= '0;
          divisor[c][h]  <= live[c][h][RE_W-1:0];
        end
        numerator[c][0]   <= class_avail[c];
        numerator[c][1]   <= second_avail[c];
        count_avail[c][0] <= class_avail[c];
        count_avail[c][1] <= second_avail[c];
      end
    end
    if (state == PLAN_DIVIDE) begin
      partial   <= partial_next;
      numerator <= numerator_next;
      quotient  <= quotient_next;
    end
    // Counts of each hop, off the chain of totals. The hop-1 count has what
    // the class total leaves after the hop-0 count.
    if ((state == PLAN_DIVIDE) && (divide_cycle == '0)) begin
      for (int c = 0; c < CLASSES; c++) begin
        count[c][0] <= smaller({1'b0, live[c][0]}, avail[c]);
        count[c][1] <= total[c] - smaller({1'b0, live[c][0]}, avail[c]);
      end
    end
    // A count with fewer REs left than the symbol offers it takes every
    // step-th one, up to step * count = available - remainder
    if (state == PLAN_FINISH) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int h = 0; h < HOPS; h++) begin
          if ((count[c][h] != '0) && (COUNT_W'(count[c][h]) == live[c][h]) && (count[c][h] < count_avail[c][h])) begin
            step[c][h] <= quotient[c][h];
            span[c][h] <= count_avail[c][h] - partial[c][h][RE_W-1:0];
          end else begin
            step[c][h] <= RE_W'(1);
            span[c][h] <= count[c][h];
          end
        end
      end
    end
  end

  // Plan queue
  assign push = (state == PLAN_PUSH) && (level < LEVEL_W'(QUEUE_DEPTH));
  assign pop = plan_valid && plan_ready;
  assign plan_valid = (level != '0);
  assign plan = store[read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      write_ptr <= 1'b0;
      read_ptr <= 1'b0;
      level <= '0;
    end else begin
      if (push) write_ptr <= !write_ptr;
      if (pop) read_ptr <= !read_ptr;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) store[write_ptr] <= entry;
  end

endmodule
