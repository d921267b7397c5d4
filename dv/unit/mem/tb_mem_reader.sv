// Random read requester: whole bursts only, checks order, data and errors
module tb_mem_reader
  import ly_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned QUOTA = 4,
    parameter longint BASE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic releasing,
    input int unsigned bursts,
    input int unsigned issue_pct,
    ly_rd_if.req port,
    output logic done,
    output int unsigned errors,
    output int unsigned max_outstanding
);

  localparam longint REGION = 64'h10_0000;

  typedef struct {
    longint addr;
    int unsigned len;
    bit err;
  } burst_t;

  burst_t pending[$];
  int unsigned issued;
  int unsigned finished;
  int unsigned beat;

  function automatic void next_request();
    longint addr;
    int unsigned len;
    int unsigned room;
    addr = BASE + longint'($urandom_range(0, int'(REGION / 32) - 1)) * 32;
    len  = $urandom_range(0, BURST_MAX - 1);
    room = (4096 - int'(addr % 4096)) / 32;
    if (len >= room) len = room - 1;
    port.ar_addr  <= ADDR_W'(addr);
    port.ar_len   <= LEN_W'(len);
    port.ar_valid <= 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      issued <= 0;
      finished <= 0;
      beat <= 0;
      port.ar_valid <= 1'b0;
      if (releasing && bursts != 0) next_request();
    end else begin
      int unsigned outstanding;
      outstanding = pending.size();

      // Grant
      if (port.ar_valid && port.ar_ready) begin
        burst_t item;
        item.addr = longint'(port.ar_addr);
        item.len  = int'(port.ar_len);
        item.err  = burst_err(item.addr, 1'b0);
        pending.push_back(item);
        issued <= issued + 1;
        port.ar_valid <= 1'b0;
        if (issued + 1 < bursts && ($urandom % 100) < issue_pct) next_request();
      end else if (!port.ar_valid && issued < bursts && ($urandom % 100) < issue_pct) begin
        next_request();
      end

      // Beats come back in request order
      if (port.r_valid) begin
        if (outstanding == 0) begin
          $error("FAIL: read beat with nothing outstanding");
          errors <= errors + 1;
        end else begin
          burst_t head;
          head = pending[0];
          if (port.r_err !== head.err) begin
            $error("FAIL: r_err %0d, expected %0d at %h", port.r_err, head.err, head.addr);
            errors <= errors + 1;
          end
          if (!head.err && port.r_data !== read_beat((head.addr >> 5) + longint'(beat))) begin
            $error("FAIL: read data at %h beat %0d", head.addr, beat);
            errors <= errors + 1;
          end
          if (port.r_last !== (beat == head.len)) begin
            $error("FAIL: r_last on beat %0d of %0d at %h", beat, head.len + 1, head.addr);
            errors <= errors + 1;
          end
          if (port.r_last) begin
            void'(pending.pop_front());
            finished <= finished + 1;
            beat <= 0;
          end else begin
            beat <= beat + 1;
          end
        end
      end
      if (pending.size() > QUOTA) begin
        $error("FAIL: %0d reads outstanding, quota %0d", pending.size(), QUOTA);
        errors <= errors + 1;
      end
      if (pending.size() > max_outstanding) max_outstanding <= pending.size();
    end
  end

  assign done = (finished == bursts);

  initial begin
    errors = 0;
    max_outstanding = 0;
  end

endmodule
