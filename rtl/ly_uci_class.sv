// One count stage of the UCI walker. A count's REs in a symbol are every
// step-th RE of its own index space, so we rank the chunk's REs in that space
// and mark those whose index is below the plan's span and a multiple of the
// step. The hop-0 count's space holds the REs that the earlier classes left,
// and the hop-1 count's space holds what the hop-0 count of the same class
// left in turn. The index is kept modulo a period of at least 16, which a chunk
// of 16 REs crosses at most once.
module ly_uci_class
  import ly_uci_pkg::*;
#(
    parameter int unsigned CLASS = CLASS_R,
    parameter int unsigned HOP   = 0
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic ack_small,
    input logic load,
    input logic [RE_W-1:0] load_index,
    input logic [RE_W-1:0] load_phase,
    input logic in_valid,
    input uci_chunk_t in_chunk,
    input count_marks_t in_marks,
    input count_marks_t in_space,
    input count_index_t in_index,
    input count_index_t in_phase,
    output logic out_valid,
    output uci_chunk_t out_chunk,
    output count_marks_t out_marks,
    output count_marks_t out_space,
    output count_index_t out_index,
    output count_index_t out_phase
);

  localparam int unsigned NEXT_CLASS = (CLASS + 1 < CLASSES) ? CLASS + 1 : CLASS;

  // Counts and steps travel on for the cursor and the checker
  /* verilator lint_off UNUSEDSIGNAL */
  class_plan_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHUNK_RES-1:0] present;
  logic [CHUNK_RES-1:0] space;
  logic [CHUNK_RES-1:0] next_space;
  logic [CHUNK_RES-1:0] marks;
  logic [CHUNK_RES-1:0] class_marks;
  logic [CHUNK_RES-1:0] r_marks;
  logic [CHUNK_RES-1:0] wanted;
  logic [CHUNK_RES-1:0][RANK_W-2:0] rank;
  logic [RANK_W-1:0] taken;
  logic symbol_first;
  logic [RE_W-1:0] index;
  logic [RE_W-1:0] phase;
  logic [RE_W-1:0] index_base;
  logic [RE_W-1:0] phase_base;
  logic [RE_W-1:0] left;
  logic [RE_W-1:0] gap;
  logic [RE_W-1:0] phase_sum;
  logic [RE_W-1:0] phase_next;

  assign plan = in_chunk.plan.classes[CLASS][HOP];
  assign present = res_below(in_chunk.res);

  // Index space of the count. The hop-0 stage hands its leftovers to the
  // hop-1 stage, and the hop-1 stage works out the next class's space from
  // both marks, which keeps the HARQ-ACK form off the next stage's ranking
  // path.
  assign space = ((CLASS == CLASS_R) && (HOP == 0)) ? present : in_space[CLASS][HOP];
  assign class_marks = (HOP == 0) ? marks : (marks | in_marks[CLASS][0]);
  assign r_marks = (CLASS == CLASS_R) ? class_marks : (in_marks[CLASS_R][0] | in_marks[CLASS_R][1]);

  always_comb begin
    if (HOP == 0) begin
      next_space = space & ~marks;
    end else begin
      case (CLASS)
        CLASS_R: next_space = present & ~class_marks;
        CLASS_CSI1: next_space = present & ~class_marks & ~(ack_small ? '0 : r_marks);
        CLASS_CSI2: next_space = r_marks;
        default: next_space = '0;
      endcase
    end
  end

  // Rank of each RE in the space
  always_comb begin
    for (int j = 0; j < CHUNK_RES; j++) rank[j] = (RANK_W - 1)'(count_res(space & res_below(RANK_W'(j))));
  end
  assign taken = count_res(space);

  // Position at the chunk's first RE
  assign symbol_first = (in_chunk.re == '0);
  assign index_base = symbol_first ? '0 : index;
  assign phase_base = symbol_first ? '0 : phase;
  assign left = (index_base < plan.span) ? plan.span - index_base : '0;
  assign gap = (phase_base == '0) ? '0 : plan.period - phase_base;

  // Mark wanted at each rank, from the stage's position and plan alone. We
  // work it out beside the ranking and let the space select it by rank, which
  // keeps the phase add and the modulo off the path from one stage's space to
  // the next stage's.
  always_comb begin
    logic [RANK_W:0] sum;
    logic [RANK_W-1:0] wrapped;
    logic hit;
    for (int k = 0; k < CHUNK_RES; k++) begin
      sum = phase_base[RANK_W:0] + (RANK_W + 1)'(k);
      wrapped = RANK_W'((sum >= plan.period[RANK_W:0]) ? sum - plan.period[RANK_W:0] : sum);
      if (plan.short_step) hit = plan.pattern[wrapped];
      else hit = (RE_W'(k) == gap);
      wanted[k] = (RE_W'(k) < left) && hit;
    end
  end

  // Marks
  always_comb begin
    for (int j = 0; j < CHUNK_RES; j++) marks[j] = space[j] && wanted[rank[j]];
  end

  // Position after the chunk
  assign phase_sum  = phase_base + RE_W'(taken);
  assign phase_next = (phase_sum >= plan.period) ? phase_sum - plan.period : phase_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index <= '0;
      phase <= '0;
    end else if (load) begin
      index <= load_index;
      phase <= load_phase;
    end else if (advance && in_valid) begin
      index <= index_base + RE_W'(taken);
      phase <= phase_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (load) out_valid <= 1'b0;
    else if (advance) out_valid <= in_valid;
  end

  // Chunk and the count's marks, and its position for the cursor
  always_ff @(posedge clk) begin
    if (advance) begin
      out_chunk <= in_chunk;
      out_marks <= in_marks;
      out_marks[CLASS][HOP] <= marks;
      out_space <= in_space;
      out_space[CLASS][HOP] <= space;
      if (HOP == 0) out_space[CLASS][1] <= next_space;
      else if (CLASS + 1 < CLASSES) out_space[NEXT_CLASS][0] <= next_space;
      out_index <= in_index;
      out_index[CLASS][HOP] <= index_base;
      out_phase <= in_phase;
      out_phase[CLASS][HOP] <= phase_base;
    end
  end

endmodule
