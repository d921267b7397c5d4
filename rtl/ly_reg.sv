// Register file on the AXI4-Lite port: global control, counters, interrupt and per-UE tables.
// AW and W are caught in their own holding registers, in either order, and the write is
// performed once both are held and the previous response has gone. A read is answered from
// a registered mux one cycle after its address is held. Every ready and valid output is
// forced low while rst_n is low.
module ly_reg
  import ly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

           ly_cfg_if.reg_side  cfg,
           ly_stat_if.reg_side stat,
    output logic               irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [31:0] ID_VALUE = 32'h4C59_0100;
  localparam logic [31:0] DEADLINE_HORIZON_RESET = 32'h4000_0000;

  // Global map
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CYCLE_LO = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] ADDR_CYCLE_HI = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] ADDR_DEADLINE_HORIZON = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] ADDR_CPL_ERR = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] ADDR_CPL_PENDING_0 = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] ADDR_CPL_PENDING_1 = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] ADDR_COUNTERS = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] ADDR_UCI_INCOMPLETE = 16'h0088;
  localparam logic [REG_ADDR_W-1:0] ADDR_UE_BASE = 16'h1000;

  // Per-UE map, offsets inside a UE's 128-byte block
  localparam int unsigned UE_STRIDE_SHIFT = 7;
  localparam logic [6:0] UE_CTRL = 7'h00;
  localparam logic [6:0] UE_CFG = 7'h04;
  localparam logic [6:0] DESC_BASE_LO = 7'h08;
  localparam logic [6:0] DESC_BASE_HI = 7'h0C;
  localparam logic [6:0] DESC_SIZE = 7'h10;
  localparam logic [6:0] DESC_PROD = 7'h14;
  localparam logic [6:0] DESC_CONS = 7'h18;
  localparam logic [6:0] UE_STATUS = 7'h1C;
  localparam logic [6:0] CPL_BASE_LO = 7'h20;
  localparam logic [6:0] CPL_BASE_HI = 7'h24;
  localparam logic [6:0] CPL_SIZE = 7'h28;
  localparam logic [6:0] CPL_IDX = 7'h2C;
  localparam logic [6:0] CPL_READ = 7'h30;
  localparam logic [6:0] SB_BASE_LO = 7'h38;
  localparam logic [6:0] SB_BASE_HI = 7'h3C;
  localparam logic [6:0] SB_LIMIT_LO = 7'h40;
  localparam logic [6:0] SB_LIMIT_HI = 7'h44;
  localparam logic [6:0] RES_BASE_LO = 7'h48;
  localparam logic [6:0] RES_BASE_HI = 7'h4C;
  localparam logic [6:0] RES_LIMIT_LO = 7'h50;
  localparam logic [6:0] RES_LIMIT_HI = 7'h54;

  // Interrupt causes
  localparam int unsigned IRQ_BITS = 5;
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_CPL_WRITE_ERR = 1;
  localparam int unsigned IRQ_RESULT_WRITE_ERR = 2;
  localparam int unsigned IRQ_REJECT = 3;
  localparam int unsigned IRQ_MEM_ERR = 4;

  // Event counters in address order from 0x40. Every slice has its own four
  // engine counters, slice 0 at 0x68 and slice 1 at 0x78. The UCI counter is the
  // last one and sits at 0x88 in every build, after a gap with one slice.
  localparam int unsigned CNT_JOBS_ACCEPTED = 0;
  localparam int unsigned CNT_JOBS_REJECTED = 1;
  localparam int unsigned CNT_TB_PASS = 2;
  localparam int unsigned CNT_TB_FAIL = 3;
  localparam int unsigned CNT_CB_PASS = 4;
  localparam int unsigned CNT_CB_FAIL = 5;
  localparam int unsigned CNT_DEADLINE_ABORTS = 6;
  localparam int unsigned CNT_EVICTIONS = 7;
  localparam int unsigned CNT_MEM_ERRORS = 8;
  localparam int unsigned CNT_CPL_WRITE_ERRORS = 9;
  localparam int unsigned CNT_ENGINE = 10;
  localparam int unsigned ENGINE_COUNTERS = 4;
  localparam int unsigned CNT_UCI_INCOMPLETE = CNT_ENGINE + ENGINE_COUNTERS * ENGINES;
  localparam int unsigned COUNTERS = CNT_UCI_INCOMPLETE + 1;

  // Engine counters of a slice, offsets from its first counter
  localparam int unsigned ENGINE_BUSY = 0;
  localparam int unsigned ENGINE_ISSUE = 1;
  localparam int unsigned ENGINE_MULTI = 2;
  localparam int unsigned ENGINE_MULTI_ISSUE = 3;

  function automatic logic [REG_ADDR_W-1:0] counter_addr(input int index);
    return (index == int'(CNT_UCI_INCOMPLETE)) ? ADDR_UCI_INCOMPLETE : ADDR_COUNTERS + REG_ADDR_W'(4 * index);
  endfunction

  localparam int unsigned PENDING_WORDS = 2;
  localparam int unsigned PENDING_BITS = 32 * PENDING_WORDS;

  // Register storage
  logic enable;
  logic [CYCLE_W-1:0] cycle;
  logic [31:0] cycle_hi_latch;
  logic [DEADLINE_W-1:0] deadline_horizon;
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic cpl_err_valid;
  logic [UE_W-1:0] cpl_err_ue;
  logic [15:0] cpl_err_slot;
  logic [31:0] counter[COUNTERS];
  logic [PENDING_BITS-1:0] pending;
  logic idle;

  logic ue_enable[UES];
  logic [ADDR_W-1:0] desc_base[UES];
  logic [15:0] desc_size[UES];
  logic [15:0] desc_prod[UES];
  logic [ADDR_W-1:0] cpl_base[UES];
  logic [15:0] cpl_size[UES];
  logic [15:0] cpl_read[UES];
  logic [SCALE_W-1:0] scale[UES];
  logic [WEIGHT_W-1:0] weight[UES];
  logic sb_format[UES];
  logic [ADDR_W-1:0] sb_base[UES];
  logic [ADDR_W-1:0] sb_limit[UES];
  logic [ADDR_W-1:0] res_base[UES];
  logic [ADDR_W-1:0] res_limit[UES];

  // Settings to the units
  assign cfg.enable = enable;
  assign cfg.cycle = cycle;
  assign cfg.deadline_horizon = deadline_horizon;
  assign cfg.ue_enable = ue_enable;
  assign cfg.desc_base = desc_base;
  assign cfg.desc_size = desc_size;
  assign cfg.desc_prod = desc_prod;
  assign cfg.cpl_base = cpl_base;
  assign cfg.cpl_size = cpl_size;
  assign cfg.cpl_read = cpl_read;
  assign cfg.scale = scale;
  assign cfg.weight = weight;
  assign cfg.sb_format = sb_format;
  assign cfg.sb_base = sb_base;
  assign cfg.sb_limit = sb_limit;
  assign cfg.res_base = res_base;
  assign cfg.res_limit = res_limit;

  // Write address and data holding registers
  logic aw_full;
  logic [REG_ADDR_W-1:2] aw_addr;
  logic w_full;
  logic [REG_DATA_W-1:0] w_data;
  logic [3:0] w_strb;
  logic b_pending;
  logic write_go;

  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready = rst_n && !w_full;
  assign s_axil_bvalid = rst_n && b_pending;
  assign s_axil_bresp = RESP_OKAY;
  assign write_go = aw_full && w_full && !b_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full <= 1'b0;
      b_pending <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_full <= 1'b1;
      else if (write_go) aw_full <= 1'b0;

      if (s_axil_wvalid && s_axil_wready) w_full <= 1'b1;
      else if (write_go) w_full <= 1'b0;

      if (write_go) b_pending <= 1'b1;
      else if (s_axil_bready) b_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr[REG_ADDR_W-1:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Read address holding register
  logic ar_full;
  logic [REG_ADDR_W-1:2] ar_addr;
  logic r_pending;
  logic read_go;
  logic [REG_DATA_W-1:0] read_value;

  assign s_axil_arready = rst_n && !ar_full;
  assign s_axil_rvalid = rst_n && r_pending;
  assign s_axil_rresp = RESP_OKAY;
  assign read_go = ar_full && !r_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full   <= 1'b0;
      r_pending <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) ar_full <= 1'b1;
      else if (read_go) ar_full <= 1'b0;

      if (read_go) r_pending <= 1'b1;
      else if (s_axil_rready) r_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) ar_addr <= s_axil_araddr[REG_ADDR_W-1:2];
    if (read_go) s_axil_rdata <= read_value;
  end

  // Address decode, byte offsets inside a word are ignored
  logic unused_byte_offsets;

  assign unused_byte_offsets = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  logic [REG_ADDR_W-1:0] wr_word;
  logic [REG_ADDR_W-1:0] aw_word;
  logic [REG_ADDR_W-1:0] aw_ue_offset;
  logic wr_ue_hit;
  logic [UE_W-1:0] wr_ue;
  logic [6:0] wr_reg;
  logic [REG_ADDR_W-1:0] rd_word;
  logic [REG_ADDR_W-1:0] ar_word;
  logic [REG_ADDR_W-1:0] ar_ue_offset;
  logic rd_ue_hit;
  logic [UE_W-1:0] rd_ue;
  logic [6:0] rd_reg;

  // The per-UE decode of an address is registered with the address, so the
  // read mux, the write merge and its range checks start from flops.
  assign wr_word = {aw_addr, 2'b00};
  assign aw_word = {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
  assign aw_ue_offset = aw_word - ADDR_UE_BASE;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      wr_ue_hit <= (aw_word >= ADDR_UE_BASE) && (32'(aw_ue_offset >> UE_STRIDE_SHIFT) < UES);
      wr_ue <= aw_ue_offset[UE_STRIDE_SHIFT+:UE_W];
      wr_reg <= aw_ue_offset[6:0];
    end
  end

  assign rd_word = {ar_addr, 2'b00};
  assign ar_word = {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
  assign ar_ue_offset = ar_word - ADDR_UE_BASE;

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      rd_ue_hit <= (ar_word >= ADDR_UE_BASE) && (32'(ar_ue_offset >> UE_STRIDE_SHIFT) < UES);
      rd_ue <= ar_ue_offset[UE_STRIDE_SHIFT+:UE_W];
      rd_reg <= ar_ue_offset[6:0];
    end
  end

  // Byte-strobe merge
  logic [31:0] strobe_mask;

  always_comb begin
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{w_strb[b]}};
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value, input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Per-UE register views, port 0 for the read mux and port 1 for the write merge
  localparam int unsigned VIEW_READ = 0;
  localparam int unsigned VIEW_WRITE = 1;
  logic [UE_W-1:0] view_ue[2];
  logic [6:0] view_reg[2];
  logic [31:0] view[2];

  assign view_ue[VIEW_READ]   = rd_ue;
  assign view_reg[VIEW_READ]  = rd_reg;
  assign view_ue[VIEW_WRITE]  = wr_ue;
  assign view_reg[VIEW_WRITE] = wr_reg;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic [UE_W-1:0] ue;
      logic [31:0] value;
      ue = view_ue[port];
      value = '0;
      case (view_reg[port])
        UE_CTRL: value[0] = ue_enable[ue];
        UE_CFG: begin
          value[SCALE_W-1:0] = scale[ue];
          value[8+:WEIGHT_W] = weight[ue];
          value[16] = sb_format[ue];
        end
        DESC_BASE_LO: value = {desc_base[ue][31:6], 6'b0};
        DESC_BASE_HI: value[ADDR_W-33:0] = desc_base[ue][ADDR_W-1:32];
        DESC_SIZE: value[15:0] = desc_size[ue];
        DESC_PROD: value[15:0] = desc_prod[ue];
        DESC_CONS: value[15:0] = stat.desc_cons[ue];
        UE_STATUS: begin
          value[2:0] = stat.tags_held[ue];
          value[8]   = (stat.tags_held[ue] != '0);
        end
        CPL_BASE_LO: value = {cpl_base[ue][31:5], 5'b0};
        CPL_BASE_HI: value[ADDR_W-33:0] = cpl_base[ue][ADDR_W-1:32];
        CPL_SIZE: value[15:0] = cpl_size[ue];
        CPL_IDX: value[15:0] = stat.cpl_idx[ue];
        CPL_READ: value[15:0] = cpl_read[ue];
        SB_BASE_LO: value = {sb_base[ue][31:5], 5'b0};
        SB_BASE_HI: value[ADDR_W-33:0] = sb_base[ue][ADDR_W-1:32];
        SB_LIMIT_LO: value = {sb_limit[ue][31:5], 5'b0};
        SB_LIMIT_HI: value[ADDR_W-33:0] = sb_limit[ue][ADDR_W-1:32];
        RES_BASE_LO: value = {res_base[ue][31:5], 5'b0};
        RES_BASE_HI: value[ADDR_W-33:0] = res_base[ue][ADDR_W-1:32];
        RES_LIMIT_LO: value = {res_limit[ue][31:5], 5'b0};
        RES_LIMIT_HI: value[ADDR_W-33:0] = res_limit[ue][ADDR_W-1:32];
        default: value = '0;
      endcase
      view[port] = value;
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    if (rd_ue_hit) begin
      read_value = view[VIEW_READ];
    end else if (rd_word >= ADDR_COUNTERS && rd_word <= ADDR_UCI_INCOMPLETE) begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (rd_word == counter_addr(i)) read_value = counter[i];
      end
    end else begin
      case (rd_word)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_BUILD: read_value = {8'(UES), 4'(ENGINES), 4'(CONTEXTS), 16'(LANES)};
        ADDR_CTRL: read_value[0] = enable;
        ADDR_STATUS: read_value[0] = idle;
        ADDR_CYCLE_LO: read_value = cycle[31:0];
        ADDR_CYCLE_HI: read_value = cycle_hi_latch;
        ADDR_DEADLINE_HORIZON: read_value = deadline_horizon;
        ADDR_IRQ_STATUS: read_value[IRQ_BITS-1:0] = irq_status;
        ADDR_IRQ_ENABLE: read_value[IRQ_BITS-1:0] = irq_enable;
        ADDR_CPL_ERR: begin
          read_value[0] = cpl_err_valid;
          read_value[8+:UE_W] = cpl_err_ue;
          read_value[31:16] = cpl_err_slot;
        end
        ADDR_CPL_PENDING_0: read_value = pending[31:0];
        ADDR_CPL_PENDING_1: read_value = pending[63:32];
        default: read_value = '0;
      endcase
    end
  end

  // Global write strobes
  logic write_global;
  logic write_ue;
  logic [31:0] write_ue_value;
  logic [15:0] write_prod_value;
  logic [15:0] write_read_value;
  logic [15:0] write_desc_size_value;
  logic [15:0] write_cpl_size_value;
  logic irq_clear_cpl_err;
  logic [IRQ_BITS-1:0] irq_clear;
  logic counter_clear[COUNTERS];

  assign write_global = write_go && !wr_ue_hit;
  assign write_ue = write_go && wr_ue_hit;
  assign write_ue_value = merge(view[VIEW_WRITE], w_data, strobe_mask);

  // The two ring indexes and the two ring sizes are also merged from their own
  // registers, which keeps the full register view off the path of their range
  // checks. The size muxes are the ones the index checks read already.
  assign write_prod_value = 16'(merge(32'(desc_prod[wr_ue]), w_data, strobe_mask));
  assign write_read_value = 16'(merge(32'(cpl_read[wr_ue]), w_data, strobe_mask));
  assign write_desc_size_value = 16'(merge(32'(desc_size[wr_ue]), w_data, strobe_mask));
  assign write_cpl_size_value = 16'(merge(32'(cpl_size[wr_ue]), w_data, strobe_mask));

  always_comb begin
    irq_clear = '0;
    if (write_global && wr_word == ADDR_IRQ_STATUS && w_strb[0]) irq_clear = w_data[IRQ_BITS-1:0];
    irq_clear[IRQ_CPL] = 1'b0;
  end
  assign irq_clear_cpl_err = irq_clear[IRQ_CPL_WRITE_ERR];

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) begin
      counter_clear[i] = write_global && (w_strb != '0) && (wr_word == counter_addr(i));
    end
  end

  // Global registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      deadline_horizon <= DEADLINE_HORIZON_RESET;
      irq_enable <= '0;
    end else if (write_global) begin
      case (wr_word)
        ADDR_CTRL: if (w_strb[0]) enable <= w_data[0];
        ADDR_DEADLINE_HORIZON: deadline_horizon <= merge(deadline_horizon, w_data, strobe_mask);
        ADDR_IRQ_ENABLE: if (w_strb[0]) irq_enable <= w_data[IRQ_BITS-1:0];
        default: ;
      endcase
    end
  end

  // Free-running cycle counter. The high word is captured when the low word is
  // read. The carry into the high word is registered a cycle ahead, when the low
  // word is one short of wrapping, to keep a 64-bit add out of one cycle.
  logic cycle_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      cycle_carry <= 1'b0;
      cycle_hi_latch <= '0;
    end else begin
      cycle[31:0]  <= cycle[31:0] + 1'b1;
      cycle[63:32] <= cycle[63:32] + 32'(cycle_carry);
      cycle_carry  <= cycle[31:0] == 32'hFFFF_FFFE;
      if (read_go && rd_word == ADDR_CYCLE_LO) cycle_hi_latch <= cycle[63:32];
    end
  end

  // Event counters; an event in the cycle of a clearing write counts
  logic counter_event[COUNTERS];

  assign counter_event[CNT_JOBS_ACCEPTED] = stat.ev_job_accepted;
  assign counter_event[CNT_JOBS_REJECTED] = stat.ev_job_rejected;
  assign counter_event[CNT_TB_PASS] = stat.ev_tb_pass;
  assign counter_event[CNT_TB_FAIL] = stat.ev_tb_fail;
  assign counter_event[CNT_CB_PASS] = stat.ev_cb_pass;
  assign counter_event[CNT_CB_FAIL] = stat.ev_cb_fail;
  assign counter_event[CNT_DEADLINE_ABORTS] = stat.ev_deadline_abort;
  assign counter_event[CNT_EVICTIONS] = stat.ev_eviction;
  assign counter_event[CNT_MEM_ERRORS] = stat.ev_mem_err || stat.ev_sb_write_err;
  assign counter_event[CNT_CPL_WRITE_ERRORS] = stat.ev_cpl_write_err;
  assign counter_event[CNT_UCI_INCOMPLETE] = stat.ev_uci_incomplete;

  for (genvar slice = 0; slice < ENGINES; slice++) begin : g_engine_counters
    localparam int unsigned FIRST = CNT_ENGINE + ENGINE_COUNTERS * slice;

    assign counter_event[FIRST+ENGINE_BUSY] = stat.ev_engine_busy[slice];
    assign counter_event[FIRST+ENGINE_ISSUE] = stat.ev_engine_issue[slice];
    assign counter_event[FIRST+ENGINE_MULTI] = stat.ev_engine_multi[slice];
    assign counter_event[FIRST+ENGINE_MULTI_ISSUE] = stat.ev_engine_multi_issue[slice];
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < COUNTERS; i++) begin
      if (!rst_n) counter[i] <= '0;
      else if (counter_clear[i]) counter[i] <= 32'(counter_event[i]);
      else if (counter_event[i]) counter[i] <= counter[i] + 1'b1;
    end
  end

  // Interrupt causes; a new event wins over a clear in the same cycle. Every
  // cause reaches irq two cycles after it changes: an error bit and its enable
  // through irq_err_q, the completion cause through pending, and its enable
  // through irq_cpl_enable_q.
  logic [IRQ_BITS-1:0] irq_set;
  logic any_enabled_pending;
  logic irq_err_q;
  logic irq_cpl_enable_q;

  assign any_enabled_pending = |pending;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CPL_WRITE_ERR] = stat.ev_cpl_write_err;
    irq_set[IRQ_RESULT_WRITE_ERR] = stat.ev_result_write_err || stat.ev_uci_write_err;
    irq_set[IRQ_REJECT] = stat.ev_job_rejected;
    irq_set[IRQ_MEM_ERR] = stat.ev_mem_err || stat.ev_sb_write_err;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      cpl_err_valid <= 1'b0;
      cpl_err_ue <= '0;
      cpl_err_slot <= '0;
      irq_err_q <= 1'b0;
      irq_cpl_enable_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_status[IRQ_CPL] <= any_enabled_pending;
      irq_err_q <= |(irq_status[IRQ_BITS-1:IRQ_CPL+1] & irq_enable[IRQ_BITS-1:IRQ_CPL+1]);
      irq_cpl_enable_q <= irq_enable[IRQ_CPL];
      irq <= irq_err_q || (any_enabled_pending && irq_cpl_enable_q);

      if (stat.ev_cpl_write_err) begin
        cpl_err_valid <= 1'b1;
        cpl_err_ue <= stat.cpl_err_ue;
        cpl_err_slot <= stat.cpl_err_slot;
      end else if (irq_clear_cpl_err) begin
        cpl_err_valid <= 1'b0;
        cpl_err_ue <= '0;
        cpl_err_slot <= '0;
      end
    end
  end

  // Enabled UEs with unread completions, and idle, registered to keep the wide compares off the read path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      idle <= 1'b1;
    end else begin
      pending <= '0;
      idle <= 1'b1;
      for (int u = 0; u < UES; u++) begin
        pending[u] <= ue_enable[u] && (stat.cpl_idx[u] != cpl_read[u]);
        if (stat.tags_held[u] != '0) idle <= 1'b0;
      end
    end
  end

  // Per-UE registers. Ring geometry is frozen while the UE is enabled or holds a tag.
  // A size below 2 is ignored, so a size is 0 until a valid one is written. The
  // fetch needs no gate of its own, because DESC_PROD can't leave 0 while
  // DESC_SIZE is 0, and the job queue finds no completion room while CPL_SIZE is 0.
  logic ring_locked;

  assign ring_locked = ue_enable[wr_ue] || (stat.tags_held[wr_ue] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < UES; u++) begin
        ue_enable[u] <= 1'b0;
        desc_base[u] <= '0;
        desc_size[u] <= '0;
        desc_prod[u] <= '0;
        cpl_base[u] <= '0;
        cpl_size[u] <= '0;
        cpl_read[u] <= '0;
        scale[u] <= '0;
        weight[u] <= '0;
        sb_format[u] <= 1'b0;
        sb_base[u] <= '0;
        sb_limit[u] <= '0;
        res_base[u] <= '0;
        res_limit[u] <= '0;
      end
    end else if (write_ue) begin
      case (wr_reg)
        UE_CTRL: ue_enable[wr_ue] <= write_ue_value[0];
        UE_CFG: begin
          scale[wr_ue]  <= write_ue_value[SCALE_W-1:0];
          weight[wr_ue] <= write_ue_value[8+:WEIGHT_W];
          sb_format[wr_ue] <= write_ue_value[16];
        end
        DESC_BASE_LO: if (!ring_locked) desc_base[wr_ue][31:0] <= {write_ue_value[31:6], 6'b0};
        DESC_BASE_HI: if (!ring_locked) desc_base[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        DESC_SIZE: if (!ring_locked && write_desc_size_value >= 16'd2) desc_size[wr_ue] <= write_desc_size_value;
        DESC_PROD: if (write_prod_value < desc_size[wr_ue]) desc_prod[wr_ue] <= write_prod_value;
        CPL_BASE_LO: if (!ring_locked) cpl_base[wr_ue][31:0] <= {write_ue_value[31:5], 5'b0};
        CPL_BASE_HI: if (!ring_locked) cpl_base[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        CPL_SIZE: if (!ring_locked && write_cpl_size_value >= 16'd2) cpl_size[wr_ue] <= write_cpl_size_value;
        CPL_READ: if (write_read_value < cpl_size[wr_ue]) cpl_read[wr_ue] <= write_read_value;
        SB_BASE_LO: sb_base[wr_ue][31:0] <= {write_ue_value[31:5], 5'b0};
        SB_BASE_HI: sb_base[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        SB_LIMIT_LO: sb_limit[wr_ue][31:0] <= {write_ue_value[31:5], 5'b0};
        SB_LIMIT_HI: sb_limit[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        RES_BASE_LO: res_base[wr_ue][31:0] <= {write_ue_value[31:5], 5'b0};
        RES_BASE_HI: res_base[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        RES_LIMIT_LO: res_limit[wr_ue][31:0] <= {write_ue_value[31:5], 5'b0};
        RES_LIMIT_HI: res_limit[wr_ue][ADDR_W-1:32] <= write_ue_value[ADDR_W-33:0];
        default: ;
      endcase
    end
  end

endmodule
