// Terminator: counts the unsatisfied rows of every layer pass as read, keeps each
// context's early-termination run, and decides early termination when a run of
// satisfied layers with unchanged decisions covers the graph. Finished contexts
// wait for the unloader, which streams the hard decisions and the block's status.
module ly_term
  import ly_pkg::*;
  import ly_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ly_core_synd_if.term synd,
    ly_core_unload_if.term unload,
    ly_result_if.src result,
    ly_hd_if.src hd,
    ly_pcrc_if.src pcrc
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned END_DELAY = 3;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic first;
    logic last;
    logic readonly;
    logic iter_first;
    logic iter_last;
  } pass_info_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    end_e reason;
    logic [ITER_W-1:0] iterations;
    logic [SYND_W-1:0] weight;
  } end_entry_t;

  // Stage T1: group counts
  logic p1_valid;
  pass_info_t p1_info;
  logic [GROUPS-1:0][GROUP_W-1:0] p1_groups;

  always_ff @(posedge clk) begin
    if (!rst_n) p1_valid <= 1'b0;
    else p1_valid <= synd.pass_valid;
  end

  always_ff @(posedge clk) begin
    p1_info <= '{
        ctx: synd.pass_ctx,
        first: synd.pass_first,
        last: synd.pass_last,
        readonly: synd.pass_readonly,
        iter_first: synd.pass_iter_first,
        iter_last: synd.pass_iter_last
    };
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] count;
      count = '0;
      for (int i = 0; i < GROUP; i++) count += GROUP_W'(synd.pass_unsat[g*GROUP+i]);
      p1_groups[g] <= count;
    end
  end

  // Stage T2: pass weight
  logic p2_valid;
  pass_info_t p2_info;
  logic [SYND_W-1:0] p2_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) p2_valid <= 1'b0;
    else p2_valid <= p1_valid;
  end

  always_ff @(posedge clk) begin
    logic [SYND_W-1:0] sum;
    sum = '0;
    for (int g = 0; g < GROUPS; g++) sum += SYND_W'(p1_groups[g]);
    p2_info   <= p1_info;
    p2_weight <= sum;
  end

  // Stage T3: layer and iteration sums
  logic [SYND_W-1:0] layer_weight;
  logic [SYND_W-1:0] current_sum[CONTEXTS];
  logic [SYND_W-1:0] last_sum[CONTEXTS];
  logic last_valid[CONTEXTS];
  logic [SYND_W-1:0] readonly_sum[CONTEXTS];
  logic [SYND_W-1:0] layer_weight_now;

  assign layer_weight_now = (p2_info.first ? '0 : layer_weight) + p2_weight;

  always_ff @(posedge clk) begin
    if (p2_valid) layer_weight <= layer_weight_now;
  end

  // Early-termination runs, from the engine's read-time and write-back flags
  logic [ROW_W-1:0] run[CONTEXTS];
  logic good;
  logic [ROW_W-1:0] run_next;

  assign good = synd.layer_satisfied && !synd.layer_changed;
  assign run_next = good ? run[synd.layer_ctx] + 1'b1 : '0;

  // End of decoding, delayed until the last pass's weight is in the sums
  logic [END_DELAY-1:0] end_valid_delay;
  logic [CTX_W-1:0] end_ctx_delay[END_DELAY];
  end_e end_reason_delay[END_DELAY];
  logic [ITER_W-1:0] end_iterations_delay[END_DELAY];
  logic end_now;
  logic [CTX_W-1:0] end_ctx;
  end_entry_t end_entry;

  assign end_now = end_valid_delay[END_DELAY-1];
  assign end_ctx = end_ctx_delay[END_DELAY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid_delay <= '0;
    end else begin
      end_valid_delay <= {end_valid_delay[END_DELAY-2:0], synd.end_valid};
    end
  end

  always_ff @(posedge clk) begin
    end_ctx_delay[0] <= synd.end_ctx;
    end_reason_delay[0] <= synd.end_reason;
    end_iterations_delay[0] <= synd.end_iterations;
    for (int s = 1; s < END_DELAY; s++) begin
      end_ctx_delay[s] <= end_ctx_delay[s-1];
      end_reason_delay[s] <= end_reason_delay[s-1];
      end_iterations_delay[s] <= end_iterations_delay[s-1];
    end
  end

  always_comb begin
    end_entry.ctx = end_ctx;
    end_entry.reason = end_reason_delay[END_DELAY-1];
    end_entry.iterations = end_iterations_delay[END_DELAY-1];
    unique case (end_reason_delay[END_DELAY-1])
      END_EARLY: end_entry.weight = '0;
      END_CAP:   end_entry.weight = readonly_sum[end_ctx];
      default:   end_entry.weight = last_valid[end_ctx] ? last_sum[end_ctx] : WEIGHT_NONE;
    endcase
  end

  // Per-context sums and runs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        run[c] <= '0;
        last_valid[c] <= 1'b0;
        readonly_sum[c] <= '0;
        current_sum[c] <= '0;
      end
      synd.early <= 1'b0;
    end else begin
      synd.early <= 1'b0;
      if (p2_valid && p2_info.last) begin
        if (p2_info.readonly) begin
          readonly_sum[p2_info.ctx] <= readonly_sum[p2_info.ctx] + layer_weight_now;
        end else begin
          logic [SYND_W-1:0] sum;
          sum = (p2_info.iter_first ? '0 : current_sum[p2_info.ctx]) + layer_weight_now;
          current_sum[p2_info.ctx] <= sum;
          if (p2_info.iter_last) begin
            last_sum[p2_info.ctx]   <= sum;
            last_valid[p2_info.ctx] <= 1'b1;
          end
        end
      end
      if (synd.layer_valid) begin
        run[synd.layer_ctx] <= run_next;
        if (good && run_next == unload.cfg[synd.layer_ctx].layers) synd.early <= 1'b1;
      end
      if (end_now) begin
        run[end_ctx] <= '0;
        last_valid[end_ctx] <= 1'b0;
        readonly_sum[end_ctx] <= '0;
        current_sum[end_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (synd.layer_valid) synd.early_ctx <= synd.layer_ctx;
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) synd.run[c] = run[c];
  end

  // Finished contexts wait here for the unloader, taken round-robin. Each
  // context ends at most once before its release, so one entry each is enough.
  logic [CONTEXTS-1:0] end_waiting;
  end_entry_t end_slot[CONTEXTS];
  logic end_head_valid;
  end_entry_t end_head;
  logic end_pop;
  logic [CTX_W-1:0] end_last;

  always_comb begin
    end_head_valid = 1'b0;
    end_head = end_slot[0];
    for (int step = 1; step <= CONTEXTS; step++) begin
      logic [CTX_W:0] sum;
      logic [CTX_W-1:0] candidate;
      sum = {1'b0, end_last} + (CTX_W + 1)'(step);
      candidate = (sum >= (CTX_W + 1)'(CONTEXTS)) ? CTX_W'(sum - (CTX_W + 1)'(CONTEXTS)) : CTX_W'(sum);
      if (!end_head_valid && end_waiting[candidate]) begin
        end_head_valid = 1'b1;
        end_head = end_slot[candidate];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_waiting <= '0;
      end_last <= '0;
    end else begin
      if (end_now) end_waiting[end_ctx] <= 1'b1;
      if (end_pop) begin
        end_waiting[end_head.ctx] <= 1'b0;
        end_last <= end_head.ctx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_now) end_slot[end_ctx] <= end_entry;
  end

  ly_term_unload u_unload (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(end_head_valid),
      .job_ctx(end_head.ctx),
      .job_reason(end_head.reason),
      .job_iterations(end_head.iterations),
      .job_weight(end_head.weight),
      .job_pop(end_pop),
      .unload(unload),
      .result(result),
      .hd(hd),
      .pcrc(pcrc)
  );

endmodule
