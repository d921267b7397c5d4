// Per code block start positions of the sub-streams, found without a divider.
// k0 comes from a restoring division in two 3-bit digits, and each sub-stream
// start i*E/Qm is reduced modulo the count of non-filler positions one bit per
// cycle, all sub-streams at once, starting at the highest bit that E needs.
// Without repetition the result is ready 8 cycles after start, and each
// doubling of E over the non-filler length adds a cycle.
module ly_ratercv_setup
  import ly_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cb_bg2,
    input logic [ZC_W-1:0] cb_zc,
    input logic [K_W-1:0] cb_filler,
    input logic [NCB_W-1:0] cb_ncb,
    input logic [1:0] cb_rv,
    input logic [3:0] cb_qm,
    input logic [E_W-1:0] cb_e,
    input logic [E_W-1:0] cb_e_max,
    output logic done,
    output logic [NCB_W-1:0] start_position[STREAMS],
    output logic [NCB_W-1:0] start_distance[STREAMS],
    output logic [STREAMS-1:0] start_in_head,
    output logic [E_W-1:0] count,
    output logic [NCB_W-1:0] filler_end,
    output logic [NCB_W-1:0] filler_distance,
    output logic [NCB_W-1:0] wrap_position,
    output logic [NCB_W-1:0] wrap_distance,
    output logic wrap_in_head,
    output logic [NCB_W-1:0] fill_end
);

  localparam int unsigned STEP_W = 3;
  localparam int unsigned QUOTIENT_W = 6;
  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned DIGITS = (1 << DIGIT_W) - 1;
  localparam int unsigned NUM_W = NCB_W + QUOTIENT_W;
  localparam int unsigned WIDE_W = E_W + NCB_W;
  localparam int unsigned SHIFT_W = $clog2(E_W + 1);
  localparam int unsigned STEP_RANK = 4;

  logic running;
  logic [STEP_W-1:0] step;
  logic [SHIFT_W-1:0] shift;
  logic summed;
  logic placed;

  // Code-block fields
  logic bg2;
  logic [ZC_W-1:0] zc;
  logic [K_W-1:0] filler;
  logic [NCB_W-1:0] ncb;
  logic [1:0] rv;
  logic [3:0] qm;
  logic [E_W-1:0] e;
  logic [E_W-1:0] e_max;

  // Buffer layout
  logic [NCB_W-1:0] head_end;
  logic [NCB_W-1:0] filler_length;
  logic [NCB_W-1:0] payload;
  logic has_filler;

  // k0 division and reduction state
  logic [NUM_W-1:0] numerator;
  logic [NUM_W-1:0] multiple[DIGITS];
  logic [QUOTIENT_W-1:0] quotient;
  logic [DIGIT_W-1:0] digit;
  logic [NUM_W-1:0] remainder;
  logic [NCB_W-1:0] k0;
  logic [NCB_W-1:0] k0_rank;
  logic [E_W-1:0] offset[STREAMS];
  logic [NCB_W-1:0] rank[STREAMS];
  logic [E_W:0] fill_sum;
  logic [SHIFT_W-1:0] shift_needed;

  // Start fields
  logic [ZC_W+4:0] info_end;
  logic [NCB_W-1:0] graph_end;
  logic [5:0] rv_factor;
  logic [6:0] columns;
  logic [E_W-1:0] quotient_e;
  logic [E_W+7:0] third_high;
  logic [E_W+7:0] third_low;

  assign info_end  = bg2 ? (ZC_W + 5)'(zc) << 3 : ((ZC_W + 5)'(zc) << 4) + ((ZC_W + 5)'(zc) << 2);
  assign graph_end = NCB_W'(info_end);

  always_comb begin
    case ({
      bg2, rv
    })
      3'b001:  rv_factor = 6'd17;
      3'b010:  rv_factor = 6'd33;
      3'b011:  rv_factor = 6'd56;
      3'b101:  rv_factor = 6'd13;
      3'b110:  rv_factor = 6'd25;
      3'b111:  rv_factor = 6'd43;
      default: rv_factor = 6'd0;
    endcase
    columns = bg2 ? 7'd50 : 7'd66;
  end

  // E / Qm, with E / 6 as a multiply by the reciprocal of 3. The factor
  // 21846 is split into its high and low byte, whose products are registered
  // a step ahead of the sum.
  always_comb begin
    case (qm)
      4'd2: quotient_e = e >> 1;
      4'd4: quotient_e = e >> 2;
      4'd6: quotient_e = E_W'((((E_W + 16)'(third_high) << 8) + (E_W + 16)'(third_low)) >> 16);
      4'd8: quotient_e = e >> 3;
      default: quotient_e = e;
    endcase
  end

  // One quotient digit of k0: the largest d with d * divisor <= the rest.
  // The multiples of the divisor are registered, already shifted for the
  // digit at hand, so each trial is one subtraction whose borrow decides.
  always_comb begin
    logic [NUM_W:0] trial;
    digit = '0;
    remainder = numerator;
    for (int d = 1; d <= DIGITS; d++) begin
      trial = {1'b0, numerator} - {1'b0, multiple[d-1]};
      if (!trial[NUM_W]) begin
        digit = DIGIT_W'(d);
        remainder = trial[NUM_W-1:0];
      end
    end
  end

  // Reduction steps that E needs: the smallest t with E < payload << t
  always_comb begin
    shift_needed = SHIFT_W'(E_W);
    for (int t = E_W; t >= 0; t--) begin
      if (WIDE_W'(e) < (WIDE_W'(payload) << t)) shift_needed = SHIFT_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
        step <= '0;
        done <= 1'b0;
      end else if (running) begin
        if (step != STEP_W'(STEP_RANK + 1)) step <= step + 1'b1;
        if (placed) begin
          running <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bg2 <= cb_bg2;
      zc <= cb_zc;
      filler <= cb_filler;
      ncb <= cb_ncb;
      rv <= cb_rv;
      qm <= cb_qm;
      e <= cb_e;
      e_max <= cb_e_max;
      shift <= '0;
      summed <= 1'b0;
      placed <= 1'b0;
    end

    if (running) begin
      // Layout, divisor and sub-stream length
      if (step == '0) begin
        filler_end <= graph_end;
        filler_distance <= ncb - graph_end;
        if (NCB_W'(filler) <= graph_end) begin
          head_end <= graph_end - NCB_W'(filler);
          filler_length <= NCB_W'(filler);
        end else begin
          head_end <= '0;
          filler_length <= graph_end;
        end
        has_filler <= (filler != '0);
        numerator  <= NUM_W'(ncb) * NUM_W'(rv_factor);
        for (int d = 1; d <= DIGITS; d++) multiple[d-1] <= (NUM_W'(zc) * NUM_W'(columns) * NUM_W'(d)) << DIGIT_W;
        third_high <= (E_W + 8)'(e >> 1) * (E_W + 8)'(8'h55);
        third_low  <= (E_W + 8)'(e >> 1) * (E_W + 8)'(8'h56);
      end

      if (step == STEP_W'(1)) begin
        payload <= ncb - filler_length;
        count <= quotient_e;
        wrap_in_head <= has_filler && (head_end != '0);
        wrap_position <= (has_filler && head_end == '0) ? filler_end : '0;
      end

      // k0 quotient, high digit then low digit
      if (step == STEP_W'(1) || step == STEP_W'(2)) begin
        numerator <= remainder;
        if (step == STEP_W'(1)) quotient <= {digit, DIGIT_W'(0)};
        else quotient[DIGIT_W-1:0] <= digit;
      end
      if (step == STEP_W'(1)) begin
        for (int d = 1; d <= DIGITS; d++) multiple[d-1] <= multiple[d-1] >> DIGIT_W;
      end

      if (step == STEP_W'(2)) begin
        for (int i = 0; i < STREAMS; i++) offset[i] <= E_W'(i) * count;
        wrap_distance <= wrap_in_head ? head_end : ncb - wrap_position;
        shift <= shift_needed;
      end

      if (step == STEP_W'(3)) k0 <= NCB_W'(quotient) * NCB_W'(zc);

      if (step == STEP_W'(STEP_RANK)) begin
        if (k0 < head_end) k0_rank <= k0;
        else if (k0 < filler_end) k0_rank <= head_end;
        else k0_rank <= k0 - filler_length;
      end

      // Fill end of the longest transmission
      if (step == STEP_W'(STEP_RANK + 1)) fill_sum <= (E_W + 1)'(k0_rank) + (E_W + 1)'(e_max);
      if (summed) begin
        if (fill_sum >= (E_W + 1)'(payload)) fill_end <= ncb;
        else if (fill_sum - 1'b1 >= (E_W + 1)'(head_end)) fill_end <= NCB_W'(fill_sum) + filler_length;
        else fill_end <= NCB_W'(fill_sum);
      end

      // Sub-stream offsets modulo the non-filler length, one bit a cycle
      if (step >= STEP_W'(3) && shift != '0) begin
        shift <= shift - 1'b1;
        for (int i = 0; i < STREAMS; i++) begin
          if (WIDE_W'(offset[i]) >= (WIDE_W'(payload) << (shift - 1'b1))) begin
            offset[i] <= offset[i] - E_W'(WIDE_W'(payload) << (shift - 1'b1));
          end
        end
      end

      if (step == STEP_W'(STEP_RANK + 1) && shift == '0 && !summed) begin
        summed <= 1'b1;
        for (int i = 0; i < STREAMS; i++) begin
          if ((E_W + 1)'(k0_rank) + (E_W + 1)'(offset[i]) >= (E_W + 1)'(payload)) rank[i] <= k0_rank + NCB_W'(offset[i]) - payload;
          else rank[i] <= k0_rank + NCB_W'(offset[i]);
        end
      end

      // Positions and distances to the next region end
      if (summed && !placed) begin
        placed <= 1'b1;
        for (int i = 0; i < STREAMS; i++) begin
          if (has_filler && rank[i] < head_end) begin
            start_position[i] <= rank[i];
            start_distance[i] <= head_end - rank[i];
            start_in_head[i]  <= 1'b1;
          end else begin
            start_position[i] <= rank[i] + filler_length;
            start_distance[i] <= ncb - rank[i] - filler_length;
            start_in_head[i]  <= 1'b0;
          end
        end
      end
    end
  end

endmodule
