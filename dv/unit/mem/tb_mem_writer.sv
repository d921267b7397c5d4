// Random write requester: AW only with the burst's data in hand, checks responses
module tb_mem_writer
  import ly_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned QUOTA = 4
) (
    input logic clk,
    input logic rst_n,
    input logic releasing,
    input int unsigned bursts,
    input int unsigned issue_pct,
    input longint base,
    ly_wr_if.req port,
    output logic done,
    output int unsigned errors,
    output int unsigned max_outstanding
);

  typedef struct {
    longint addr;
    int unsigned len;
    bit err;
    logic [DATA_W-1:0] data[BURST_MAX];
    logic [STRB_W-1:0] strb[BURST_MAX];
  } burst_t;

  burst_t next;
  burst_t sending[$];
  burst_t waiting[$];
  burst_t written[$];
  longint next_addr;
  int unsigned issued;
  int unsigned finished;
  int unsigned beat;

  // Consecutive bursts in the region, never across a 4 KB page
  function automatic void next_request();
    int unsigned len;
    int unsigned room;
    len  = $urandom_range(0, BURST_MAX - 1);
    room = (4096 - int'(next_addr % 4096)) / 32;
    if (len >= room) len = room - 1;
    next.addr = next_addr;
    next.len  = len;
    next.err  = burst_err(next_addr, 1'b1);
    for (int b = 0; b <= int'(len); b++) begin
      for (int k = 0; k < DATA_W / 32; k++) next.data[b][32*k+:32] = $urandom;
      next.strb[b] = ($urandom % 4 == 0) ? STRB_W'($urandom) : '1;
    end
    next_addr = next_addr + longint'(len + 1) * 32;
    port.aw_addr  <= ADDR_W'(next.addr);
    port.aw_len   <= LEN_W'(len);
    port.aw_valid <= 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sending.delete();
      waiting.delete();
      written.delete();
      next_addr = base;
      issued   <= 0;
      finished <= 0;
      beat = 0;
      port.aw_valid <= 1'b0;
      port.w_valid  <= 1'b0;
      if (releasing && bursts != 0) next_request();
    end else begin
      // Grant
      if (port.aw_valid && port.aw_ready) begin
        sending.push_back(next);
        issued <= issued + 1;
        port.aw_valid <= 1'b0;
        if (issued + 1 < bursts && ($urandom % 100) < issue_pct) next_request();
      end else if (!port.aw_valid && issued < bursts && ($urandom % 100) < issue_pct) begin
        next_request();
      end

      // Data of granted bursts, in grant order
      if (port.w_valid && port.w_ready) begin
        if (port.w_last) begin
          waiting.push_back(sending.pop_front());
          beat = 0;
        end else begin
          beat = beat + 1;
        end
      end
      if (sending.size() != 0) begin
        port.w_valid <= 1'b1;
        port.w_data  <= sending[0].data[beat];
        port.w_strb  <= sending[0].strb[beat];
        port.w_last  <= (beat == sending[0].len);
      end else begin
        port.w_valid <= 1'b0;
      end

      // Responses in order
      if (port.b_valid) begin
        if (waiting.size() == 0) begin
          $error("FAIL: write response with nothing outstanding");
          errors <= errors + 1;
        end else begin
          burst_t head;
          head = waiting.pop_front();
          if (port.b_err !== head.err) begin
            $error("FAIL: b_err %0d, expected %0d at %h", port.b_err, head.err, head.addr);
            errors <= errors + 1;
          end
          if (!head.err) written.push_back(head);
          finished <= finished + 1;
        end
      end
      if (sending.size() + waiting.size() > QUOTA) begin
        $error("FAIL: %0d writes outstanding, quota %0d", sending.size() + waiting.size(), QUOTA);
        errors <= errors + 1;
      end
      if (sending.size() + waiting.size() > max_outstanding) max_outstanding <= sending.size() + waiting.size();
    end
  end

  assign done = (finished == bursts);

  // Every burst that returned OKAY is in memory, merged by its strobes
  function automatic int unsigned check_memory();
    int unsigned bad;
    bad = 0;
    foreach (written[i]) begin
      for (int b = 0; b <= int'(written[i].len); b++) begin
        logic [255:0] expect_word;
        longint beat_addr;
        beat_addr   = (written[i].addr >> 5) + b;
        expect_word = pattern(beat_addr);
        for (int k = 0; k < STRB_W; k++) if (written[i].strb[b][k]) expect_word[8*k+:8] = written[i].data[b][8*k+:8];
        if (read_beat(beat_addr) !== expect_word) begin
          if (bad < 5) $display("memory mismatch at %h", beat_addr * 32);
          bad++;
        end
      end
    end
    return bad;
  endfunction

  initial begin
    errors = 0;
    max_outstanding = 0;
  end

endmodule
