// Column assembly of phase 2. Words of 32 buffer positions are cut into
// Zc-wide columns, starting at column 2, and each finished column is written
// to the context as F pass words (pass f holds positions f, f+F, ...). The two
// punctured columns are written as zeros last. A word may finish one column
// and start the next in the same cycle, so the stream keeps 32 positions a
// cycle for Zc of 32 and above. Each lane of the column register is a 2:1 mux
// whose select and rotation come from registers set a cycle ahead.
module ly_harq_col
  import ly_pkg::*;
#(
    parameter int unsigned APP_ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [ZC_W-1:0] zc,
    input logic [FOLD_W-1:0] fold,
    input logic [COL_W-1:0] cols,
    input logic abort,
    input logic stream_end,

    input logic word_valid,
    input logic [LLRS_PER_CYCLE-1:0][APP_W-1:0] word_data,
    output logic word_pop,

    output logic we,
    output logic [APP_ADDR_W-1:0] addr,
    output logic [LANES-1:0][APP_W-1:0] data,
    output logic busy
);

  localparam int unsigned WORD = LLRS_PER_CYCLE;
  localparam int unsigned OFF_W = $clog2(WORD);

  typedef enum logic [1:0] {
    IDLE,
    ZERO,
    RUN,
    FLUSH
  } state_e;

  state_e state;
  logic [ZC_MAX-1:0][APP_W-1:0] column;
  logic [ZC_MAX-1:0][APP_W-1:0] out_column;
  logic [ZC_W-1:0] col_off;
  logic [OFF_W-1:0] in_off;
  logic [ZC_W:0] lane_end;
  logic [OFF_W-1:0] shift_cur;
  logic [OFF_W-1:0] shift_spill;
  logic [COL_W-1:0] col_index;
  logic out_valid;
  logic [FOLD_W-1:0] out_pass;
  logic [COL_W-1:0] out_col;
  logic out_free;
  logic zero_col;
  logic [FOLD_W-1:0] zero_pass;
  logic zero_we;

  // Step sizes of this cycle
  logic [OFF_W:0] avail;
  logic [ZC_W-1:0] to_col;
  logic fits;
  logic exact;
  logic [OFF_W:0] spill;
  logic spill_fits;
  logic complete;
  logic final_col;
  logic step;
  logic [ZC_W-1:0] col_off_next;
  logic [OFF_W-1:0] in_off_next;

  assign out_free = !out_valid || (out_pass == fold);
  assign avail = (OFF_W + 1)'(WORD) - (OFF_W + 1)'(in_off);
  assign to_col = zc - col_off;
  assign fits = ZC_W'(avail) < to_col;
  assign exact = ZC_W'(avail) == to_col;
  assign spill = avail - (OFF_W + 1)'(to_col);
  assign spill_fits = ZC_W'(spill) < zc;
  assign complete = !fits;
  assign final_col = (col_index == cols - 1'b1);
  assign step = (state == RUN) && word_valid && (!complete || out_free);

  // Where the rest of the word goes next
  always_comb begin
    if (fits) begin
      col_off_next = col_off + ZC_W'(avail);
      in_off_next  = '0;
    end else if (exact || spill_fits) begin
      col_off_next = exact ? '0 : ZC_W'(spill);
      in_off_next  = '0;
    end else begin
      col_off_next = '0;
      in_off_next  = in_off + to_col[OFF_W-1:0];
    end
  end

  // Placement of the current and the spilled part. Lanes from col_off up to
  // lane_end take the word; those at or past Zc are cleared on the way out.
  logic [  WORD-1:0][APP_W-1:0] rot_cur;
  logic [  WORD-1:0][APP_W-1:0] rot_spill;
  logic [ZC_MAX-1:0][APP_W-1:0] column_next;
  logic [ZC_MAX-1:0][APP_W-1:0] column_done;

  always_comb begin
    for (int unsigned j = 0; j < WORD; j++) begin
      rot_cur[j]   = word_data[OFF_W'(j)+shift_cur];
      rot_spill[j] = word_data[OFF_W'(j)+shift_spill];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ZC_MAX; lane++) begin
      logic in_range;
      in_range = (ZC_W'(lane) >= col_off) && ((ZC_W + 1)'(lane) < lane_end);
      column_next[lane] = in_range ? rot_cur[lane%WORD] : column[lane];
      column_done[lane] = (ZC_W'(lane) < zc) ? column_next[lane] : '0;
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      col_off <= '0;
      in_off <= '0;
      lane_end <= (ZC_W + 1)'(WORD);
      shift_cur <= '0;
      shift_spill <= '0;
      col_index <= '0;
      out_valid <= 1'b0;
      out_pass <= '0;
      out_col <= '0;
      zero_col <= 1'b0;
      zero_pass <= '0;
    end else begin
      if (out_valid) begin
        out_pass <= out_pass + 1'b1;
        if (out_pass == fold) begin
          out_valid <= 1'b0;
          out_pass  <= '0;
        end
      end

      case (state)
        IDLE: begin
          if (start) begin
            state <= RUN;
            col_off <= '0;
            in_off <= '0;
            lane_end <= (ZC_W + 1)'(WORD);
            shift_cur <= '0;
            shift_spill <= zc[OFF_W-1:0];
            col_index <= COL_W'(2);
            out_valid <= 1'b0;
            out_pass <= '0;
            out_col <= '0;
            zero_col <= 1'b0;
            zero_pass <= '0;
          end
        end

        // Punctured columns 0 and 1, once the last column is out
        ZERO: begin
          if (abort) begin
            state <= FLUSH;
          end else if (zero_we) begin
            zero_pass <= zero_pass + 1'b1;
            if (zero_pass == fold) begin
              zero_pass <= '0;
              zero_col  <= 1'b1;
              if (zero_col) state <= FLUSH;
            end
          end
        end

        RUN: begin
          if (abort) begin
            state <= FLUSH;
          end else if (step) begin
            if (complete) begin
              out_valid <= 1'b1;
              out_pass  <= '0;
              out_col   <= col_index;
              col_index <= col_index + 1'b1;
              if (final_col) state <= ZERO;
            end
            col_off <= col_off_next;
            in_off <= in_off_next;
            lane_end <= (ZC_W + 1)'(col_off_next) + (ZC_W + 1)'(WORD) - (ZC_W + 1)'(in_off_next);
            shift_cur <= in_off_next - col_off_next[OFF_W-1:0];
            shift_spill <= in_off_next + zc[OFF_W-1:0] - col_off_next[OFF_W-1:0];
          end
        end

        // Drop what is left of the stream, let the last column go out
        FLUSH: begin
          if (!word_valid && !out_valid && stream_end) state <= IDLE;
        end

        default: state <= IDLE;
      endcase
    end
  end

  // Datapath registers hold no control state
  always_ff @(posedge clk) begin
    if (step) begin
      if (complete) begin
        out_column <= column_done;
        for (int unsigned lane = 0; lane < WORD; lane++) column[lane] <= rot_spill[lane];
      end else begin
        column <= column_next;
      end
    end
  end

  assign word_pop = ((state == FLUSH || state == ZERO) && word_valid) || (step && (fits || exact || spill_fits || final_col));

  // Pass words, lane i of pass f is position i*F + f of the column. Each lane
  // takes the four positions from i*F on, out of a copy of the column padded
  // with zeros, and picks the pass among them. The padding also clears the
  // lanes past Zc.
  localparam int unsigned GROUP = 1 << FOLD_W;
  localparam int unsigned POSITIONS = GROUP * LANES;

  logic [POSITIONS-1:0][APP_W-1:0] padded_column;
  logic [LANES-1:0][APP_W-1:0] pass_word;

  assign padded_column = (POSITIONS * APP_W)'(out_column);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [GROUP-1:0][APP_W-1:0] group;
      case (fold)
        2'd0: group = padded_column[lane+:GROUP];
        2'd1: group = padded_column[2*lane+:GROUP];
        2'd2: group = padded_column[3*lane+:GROUP];
        default: group = padded_column[4*lane+:GROUP];
      endcase
      pass_word[lane] = group[(fold == '0) ? '0 : out_pass];
    end
  end

  assign zero_we = (state == ZERO) && !out_valid;
  assign we = rst_n && (zero_we || out_valid);
  assign addr = zero_we ? APP_ADDR_W'(32'(zero_col) * FOLD_MAX + 32'(zero_pass)) : APP_ADDR_W'(32'(out_col) * FOLD_MAX + 32'(out_pass));
  always_comb begin
    data = pass_word;
    if (zero_we) data = '0;
  end
  assign busy = (state != IDLE);

endmodule
