// Result arbiter between the engine slices and the one stream to the TB CRC and
// the writer. A slice that shows any item of a code block gets the whole block,
// round-robin, and keeps the grant until that block's last data beat, its status
// and its partial CRC have gone, in whatever order they come. With one slice the
// streams pass straight through.
module ly_result_mux
  import ly_pkg::*;
#(
    // The proofs set two slices at the small build's widths
    parameter int unsigned SLICES = ENGINES
) (
    input logic clk,
    input logic rst_n,

    input logic res_valid[SLICES],
    output logic res_ready[SLICES],
    input logic [TAG_W-1:0] res_tag[SLICES],
    input logic [UE_W-1:0] res_ue[SLICES],
    input logic [C_W-1:0] res_cb[SLICES],
    input logic res_loaded[SLICES],
    input cb_result_t res_result[SLICES],

    input logic hd_valid[SLICES],
    output logic hd_ready[SLICES],
    input logic [TAG_W-1:0] hd_tag[SLICES],
    input logic [UE_W-1:0] hd_ue[SLICES],
    input logic [C_W-1:0] hd_cb[SLICES],
    input logic [BEAT_BYTES-1:0][7:0] hd_data[SLICES],
    input logic [$clog2(BEAT_BYTES+1)-1:0] hd_bytes[SLICES],
    input logic hd_last[SLICES],

    input logic pcrc_valid[SLICES],
    output logic pcrc_ready[SLICES],
    input logic [TAG_W-1:0] pcrc_tag[SLICES],
    input logic [C_W-1:0] pcrc_cb[SLICES],
    input logic [C_W-1:0] pcrc_c[SLICES],
    input logic [K_W-1:0] pcrc_payload_bits[SLICES],
    input logic pcrc_tbcrc24[SLICES],
    input logic [23:0] pcrc_crc[SLICES],

    ly_result_if.src result,
    ly_hd_if.src hd,
    ly_pcrc_if.src pcrc
);

  localparam int unsigned SELECT_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  if (SLICES == 1) begin : g_single

    assign result.valid = res_valid[0];
    assign result.tag = res_tag[0];
    assign result.ue = res_ue[0];
    assign result.cb = res_cb[0];
    assign result.loaded = res_loaded[0];
    assign result.result = res_result[0];
    assign res_ready[0] = result.ready;

    assign hd.valid = hd_valid[0];
    assign hd.tag = hd_tag[0];
    assign hd.ue = hd_ue[0];
    assign hd.cb = hd_cb[0];
    assign hd.data = hd_data[0];
    assign hd.bytes = hd_bytes[0];
    assign hd.last = hd_last[0];
    assign hd_ready[0] = hd.ready;

    assign pcrc.valid = pcrc_valid[0];
    assign pcrc.tag = pcrc_tag[0];
    assign pcrc.cb = pcrc_cb[0];
    assign pcrc.c = pcrc_c[0];
    assign pcrc.payload_bits = pcrc_payload_bits[0];
    assign pcrc.tbcrc24 = pcrc_tbcrc24[0];
    assign pcrc.crc = pcrc_crc[0];
    assign pcrc_ready[0] = pcrc.ready;

  end else begin : g_arbiter

    logic active;
    logic [SELECT_W-1:0] owner;
    logic [SELECT_W-1:0] previous;
    logic hd_done;
    logic result_done;
    logic pcrc_done;
    logic pending;
    logic [SELECT_W-1:0] pick;
    logic [SELECT_W-1:0] select;
    logic granted;
    logic block_end;

    // Next slice after the previous grant that shows an item
    always_comb begin
      logic [SELECT_W-1:0] candidate;
      pending = 1'b0;
      pick = previous;
      candidate = previous;
      for (int step = 1; step <= SLICES; step++) begin
        candidate = (candidate == SELECT_W'(SLICES - 1)) ? '0 : candidate + 1'b1;
        if (!pending && (res_valid[candidate] || hd_valid[candidate] || pcrc_valid[candidate])) begin
          pending = 1'b1;
          pick = candidate;
        end
      end
    end

    // The grant is taken as soon as an item shows, before it is accepted, so
    // that an output held by backpressure never switches to another slice.
    assign select = active ? owner : pick;
    assign granted = active || pending;

    assign block_end = (hd_done || (hd.valid && hd.ready && hd.last)) && (result_done || (result.valid && result.ready))
        && (pcrc_done || (pcrc.valid && pcrc.ready));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active <= 1'b0;
        owner <= '0;
        previous <= SELECT_W'(SLICES - 1);
        hd_done <= 1'b0;
        result_done <= 1'b0;
        pcrc_done <= 1'b0;
      end else if (granted) begin
        if (block_end) begin
          active <= 1'b0;
          previous <= select;
          hd_done <= 1'b0;
          result_done <= 1'b0;
          pcrc_done <= 1'b0;
        end else begin
          active <= 1'b1;
          owner  <= select;
          if (hd.valid && hd.ready && hd.last) hd_done <= 1'b1;
          if (result.valid && result.ready) result_done <= 1'b1;
          if (pcrc.valid && pcrc.ready) pcrc_done <= 1'b1;
        end
      end
    end

    // A stream that has finished its block stays closed until the grant moves,
    // so that no item of the slice's next block can join this one.

    // Status
    assign result.valid = res_valid[select] && !result_done;
    assign result.tag = res_tag[select];
    assign result.ue = res_ue[select];
    assign result.cb = res_cb[select];
    assign result.loaded = res_loaded[select];
    assign result.result = res_result[select];

    // Payload beats
    assign hd.valid = hd_valid[select] && !hd_done;
    assign hd.tag = hd_tag[select];
    assign hd.ue = hd_ue[select];
    assign hd.cb = hd_cb[select];
    assign hd.data = hd_data[select];
    assign hd.bytes = hd_bytes[select];
    assign hd.last = hd_last[select];

    // Partial CRC
    assign pcrc.valid = pcrc_valid[select] && !pcrc_done;
    assign pcrc.tag = pcrc_tag[select];
    assign pcrc.cb = pcrc_cb[select];
    assign pcrc.c = pcrc_c[select];
    assign pcrc.payload_bits = pcrc_payload_bits[select];
    assign pcrc.tbcrc24 = pcrc_tbcrc24[select];
    assign pcrc.crc = pcrc_crc[select];

    // Ready back to the granted slice only
    always_comb begin
      for (int s = 0; s < SLICES; s++) begin
        logic chosen;
        chosen = granted && select == SELECT_W'(s);
        res_ready[s] = chosen && !result_done && result.ready;
        hd_ready[s] = chosen && !hd_done && hd.ready;
        pcrc_ready[s] = chosen && !pcrc_done && pcrc.ready;
      end
    end

  end

endmodule
