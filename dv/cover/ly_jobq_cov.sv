// Test-plan cover points of descriptor fetch: each reason a UE's fetching waits
module ly_jobq_cov
  import ly_pkg::*;
#(
    parameter int unsigned HELD_W = 3,
    parameter int unsigned RING_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ue_enable[UES],
    input logic [15:0] desc_prod[UES],
    input logic [RING_W-1:0] fetch_next[UES],
    input logic [HELD_W-1:0] tags_held[UES],
    input logic eligible[UES],
    input logic shared_tags_used_up
);

  logic tag_cap_wait;
  logic ring_wait;

  always_comb begin
    tag_cap_wait = 1'b0;
    ring_wait = 1'b0;
    for (int u = 0; u < UES; u++) begin
      logic posted;
      posted = ue_enable[u] && desc_prod[u] != 16'(fetch_next[u]);
      if (posted && tags_held[u] == HELD_W'(TAGS_PER_UE)) tag_cap_wait = 1'b1;
      // A UE holding no tag needs no shared one, so only ring space holds it back
      if (posted && tags_held[u] == '0 && !eligible[u]) ring_wait = 1'b1;
    end
  end

  ue_tag_cap_wait :
  cover property (@(posedge clk) disable iff (!rst_n) tag_cap_wait);
  // Eligibility is registered, so a wait counts once it has lasted a few cycles
  cpl_ring_full_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ring_wait [* 4]);
  shared_tags_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) shared_tags_used_up);

endmodule

bind ly_jobq ly_jobq_cov #(
    .HELD_W(HELD_W),
    .RING_W(RING_W)
) u_ly_jobq_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ue_enable(cfg.ue_enable),
    .desc_prod(cfg.desc_prod),
    .fetch_next(fetch_next),
    .tags_held(tags_held),
    .eligible(eligible),
    .shared_tags_used_up(shared_used == SHARED_W'(SHARED_TAGS))
);
