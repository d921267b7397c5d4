// Register block testbench with a register model written from the register map
module tb_reg;
  import ly_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // The build as the register map gives it, taken from the build's defines
  // rather than from the package
`ifdef LY_SMALL
  localparam int unsigned BUILD_ENGINES = 1;
  localparam logic [31:0] BUILD_VALUE = 32'h1012_0060;
`elsif LY_ONE_ENGINE
  localparam int unsigned BUILD_ENGINES = 1;
  localparam logic [31:0] BUILD_VALUE = 32'h4014_0180;
`else
  localparam int unsigned BUILD_ENGINES = 2;
  localparam logic [31:0] BUILD_VALUE = 32'h4024_0180;
`endif

  // Ten block counters, then busy, issue, multi and multi issue of each slice, then the
  // UCI counter, which the map places at 0x88 whatever the number of slices
  localparam int unsigned ENGINE_FIRST = 10;
  localparam int unsigned CNT_UCI = ENGINE_FIRST + 4 * BUILD_ENGINES;
  localparam int unsigned COUNTERS = CNT_UCI + 1;
  localparam logic [15:0] UE_BASE = 16'h1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  ly_cfg_if cfg_bus ();
  ly_stat_if stat_bus ();

  ly_reg dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .cfg(cfg_bus.reg_side),
      .stat(stat_bus.reg_side),
      .irq(irq)
  );

  // Watchdog and error count
  int unsigned cycles = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned reset_end_cycle = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("mismatch: %s", what);
    end
  endtask

  // Ports stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      errors++;
      $error("a ready or valid output is high in reset");
    end
  end

  // Register model
  logic m_enable;
  logic [31:0] m_horizon;
  logic [4:0] m_irq_enable;
  logic [4:1] m_irq_sticky;
  logic m_cpl_err_valid;
  logic [UE_W-1:0] m_cpl_err_ue;
  logic [15:0] m_cpl_err_slot;
  logic [31:0] m_counter[COUNTERS];
  logic m_ue_enable[UES];
  logic [2:0] m_scale[UES];
  logic [7:0] m_weight[UES];
  logic m_sb_format[UES];
  logic [39:0] m_desc_base[UES];
  logic [15:0] m_desc_size[UES];
  logic [15:0] m_desc_prod[UES];
  logic [39:0] m_cpl_base[UES];
  logic [15:0] m_cpl_size[UES];
  logic [15:0] m_cpl_read[UES];
  logic [39:0] m_window[UES][4];

  function automatic void model_reset();
    m_enable = 0;
    m_horizon = 32'h4000_0000;
    m_irq_enable = 0;
    m_irq_sticky = 0;
    m_cpl_err_valid = 0;
    m_cpl_err_ue = 0;
    m_cpl_err_slot = 0;
    for (int i = 0; i < COUNTERS; i++) m_counter[i] = 0;
    for (int u = 0; u < UES; u++) begin
      m_ue_enable[u] = 0;
      m_scale[u] = 0;
      m_weight[u] = 0;
      m_sb_format[u] = 0;
      m_desc_base[u] = 0;
      m_desc_size[u] = 0;
      m_desc_prod[u] = 0;
      m_cpl_base[u] = 0;
      m_cpl_size[u] = 0;
      m_cpl_read[u] = 0;
      for (int w = 0; w < 4; w++) m_window[u][w] = 0;
    end
  endfunction

  function automatic logic [31:0] pending_word(input int word);
    logic [31:0] value = 0;
    for (int b = 0; b < 32; b++) begin
      int u = 32 * word + b;
      if (u < UES) value[b] = m_ue_enable[u] && (stat_bus.cpl_idx[u] != m_cpl_read[u]);
    end
    return value;
  endfunction

  function automatic logic cpl_cause();
    for (int u = 0; u < UES; u++) if (m_ue_enable[u] && stat_bus.cpl_idx[u] != m_cpl_read[u]) return 1;
    return 0;
  endfunction

  function automatic logic [15:0] counter_addr(input int index);
    return (index == CNT_UCI) ? 16'h0088 : 16'h40 + 16'(4 * index);
  endfunction

  function automatic int counter_at(input logic [15:0] word);
    for (int i = 0; i < COUNTERS; i++) if (counter_addr(i) == word) return i;
    return -1;
  endfunction

  function automatic logic [31:0] model_read(input logic [15:0] addr);
    logic [15:0] word = {addr[15:2], 2'b00};
    if (word >= UE_BASE && (word - UE_BASE) < 16'(UES * 128)) begin
      int u = int'((word - UE_BASE) >> 7);
      logic [6:0] offset = 7'(word - UE_BASE);
      case (offset)
        7'h00: return 32'(m_ue_enable[u]);
        7'h04: return {15'b0, m_sb_format[u], m_weight[u], 5'b0, m_scale[u]};
        7'h08: return {m_desc_base[u][31:6], 6'b0};
        7'h0C: return {24'b0, m_desc_base[u][39:32]};
        7'h10: return {16'b0, m_desc_size[u]};
        7'h14: return {16'b0, m_desc_prod[u]};
        7'h18: return {16'b0, stat_bus.desc_cons[u]};
        7'h1C: return {23'b0, stat_bus.tags_held[u] != 0, 5'b0, stat_bus.tags_held[u]};
        7'h20: return {m_cpl_base[u][31:5], 5'b0};
        7'h24: return {24'b0, m_cpl_base[u][39:32]};
        7'h28: return {16'b0, m_cpl_size[u]};
        7'h2C: return {16'b0, stat_bus.cpl_idx[u]};
        7'h30: return {16'b0, m_cpl_read[u]};
        7'h38, 7'h40, 7'h48, 7'h50: return {m_window[u][(offset-7'h38)>>3][31:5], 5'b0};
        7'h3C, 7'h44, 7'h4C, 7'h54: return {24'b0, m_window[u][(offset-7'h3C)>>3][39:32]};
        default: return 0;
      endcase
    end
    if (counter_at(word) >= 0) return m_counter[counter_at(word)];
    case (word)
      16'h0000: return 32'h4C59_0100;
      16'h0004: return BUILD_VALUE;
      16'h0008: return 32'(m_enable);
      16'h000C: begin
        for (int u = 0; u < UES; u++) if (stat_bus.tags_held[u] != 0) return 0;
        return 1;
      end
      16'h0018: return m_horizon;
      16'h0020: return {27'b0, m_irq_sticky, cpl_cause()};
      16'h0024: return {27'b0, m_irq_enable};
      16'h0028: return {m_cpl_err_slot, 2'b0, 6'(m_cpl_err_ue), 7'b0, m_cpl_err_valid};
      16'h0030: return pending_word(0);
      16'h0034: return pending_word(1);
      default:  return 0;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value, input logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = value[8*b+:8];
    return result;
  endfunction

  function automatic void model_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [15:0] word = {addr[15:2], 2'b00};
    logic [31:0] merged = merge(model_read(addr), data, strb);
    if (word >= UE_BASE && (word - UE_BASE) < 16'(UES * 128)) begin
      int u = int'((word - UE_BASE) >> 7);
      logic [6:0] offset = 7'(word - UE_BASE);
      bit locked = m_ue_enable[u] || (stat_bus.tags_held[u] != 0);
      case (offset)
        7'h00: m_ue_enable[u] = merged[0];
        7'h04: begin
          m_scale[u]  = merged[2:0];
          m_weight[u] = merged[15:8];
          m_sb_format[u] = merged[16];
        end
        7'h08: if (!locked) m_desc_base[u][31:0] = {merged[31:6], 6'b0};
        7'h0C: if (!locked) m_desc_base[u][39:32] = merged[7:0];
        7'h10: if (!locked && merged[15:0] >= 2) m_desc_size[u] = merged[15:0];
        7'h14: if (merged[15:0] < m_desc_size[u]) m_desc_prod[u] = merged[15:0];
        7'h20: if (!locked) m_cpl_base[u][31:0] = {merged[31:5], 5'b0};
        7'h24: if (!locked) m_cpl_base[u][39:32] = merged[7:0];
        7'h28: if (!locked && merged[15:0] >= 2) m_cpl_size[u] = merged[15:0];
        7'h30: if (merged[15:0] < m_cpl_size[u]) m_cpl_read[u] = merged[15:0];
        7'h38, 7'h40, 7'h48, 7'h50: m_window[u][(offset-7'h38)>>3][31:0] = {merged[31:5], 5'b0};
        7'h3C, 7'h44, 7'h4C, 7'h54: m_window[u][(offset-7'h3C)>>3][39:32] = merged[7:0];
        default: ;
      endcase
      return;
    end
    if (counter_at(word) >= 0) begin
      if (strb != 0) m_counter[counter_at(word)] = 0;
      return;
    end
    case (word)
      16'h0008: m_enable = merged[0];
      16'h0018: m_horizon = merged;
      16'h0020: begin
        if (strb[0]) begin
          m_irq_sticky = m_irq_sticky & ~data[4:1];
          if (data[1]) begin
            m_cpl_err_valid = 0;
            m_cpl_err_ue = 0;
            m_cpl_err_slot = 0;
          end
        end
      end
      16'h0024: m_irq_enable = merged[4:0];
      default:  ;
    endcase
  endfunction

  // Settings seen by the units must follow the model
  task automatic check_cfg();
    check(cfg_bus.enable == m_enable, "cfg.enable");
    check(cfg_bus.deadline_horizon == m_horizon, "cfg.deadline_horizon");
    for (int u = 0; u < UES; u++) begin
      check(cfg_bus.ue_enable[u] == m_ue_enable[u], $sformatf("cfg.ue_enable[%0d]", u));
      check(cfg_bus.scale[u] == m_scale[u] && cfg_bus.weight[u] == m_weight[u], $sformatf("cfg.scale/weight[%0d]", u));
      check(cfg_bus.sb_format[u] == m_sb_format[u], $sformatf("cfg.sb_format[%0d]", u));
      check(cfg_bus.desc_base[u] == m_desc_base[u] && cfg_bus.desc_size[u] == m_desc_size[u], $sformatf("cfg desc ring[%0d]", u));
      check(cfg_bus.desc_prod[u] == m_desc_prod[u], $sformatf("cfg.desc_prod[%0d]", u));
      check(cfg_bus.cpl_base[u] == m_cpl_base[u] && cfg_bus.cpl_size[u] == m_cpl_size[u], $sformatf("cfg cpl ring[%0d]", u));
      check(cfg_bus.cpl_read[u] == m_cpl_read[u], $sformatf("cfg.cpl_read[%0d]", u));
      check(cfg_bus.sb_base[u] == m_window[u][0] && cfg_bus.sb_limit[u] == m_window[u][1], $sformatf("cfg sb window[%0d]", u));
      check(cfg_bus.res_base[u] == m_window[u][2] && cfg_bus.res_limit[u] == m_window[u][3], $sformatf("cfg res window[%0d]", u));
    end
  endtask

  // Manager side of the port
  int unsigned b_stall_max = 3;
  int unsigned r_stall_max = 3;

  task automatic idle_port();
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 0;
    rready  = 0;
    awaddr  = 0;
    wdata   = 0;
    wstrb   = 0;
    araddr  = 0;
  endtask

  task automatic send_aw(input logic [15:0] addr, input int delay);
    repeat (delay) @(posedge clk);
    awvalid <= 1;
    awaddr  <= addr;
    do @(posedge clk); while (!awready);
    awvalid <= 0;
    awaddr  <= $urandom;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(posedge clk);
    wvalid <= 1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    wvalid <= 0;
    wdata  <= $urandom;
  endtask

  task automatic take_b();
    int stall = $urandom_range(0, b_stall_max);
    do @(posedge clk); while (!bvalid);
    repeat (stall) begin
      @(posedge clk);
      check(bvalid, "bvalid dropped before bready");
    end
    check(bresp == 2'b00, "bresp");
    bready <= 1;
    @(posedge clk);
    bready <= 0;
  endtask

  // order: 0 together, 1 address first, 2 data first
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb, input int order);
    int gap = $urandom_range(1, 6);
    fork
      send_aw(addr, order == 2 ? gap : 0);
      send_w(data, strb, order == 1 ? gap : 0);
      take_b();
    join
    model_write(addr, data, strb);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    int stall = $urandom_range(0, r_stall_max);
    arvalid <= 1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    do @(posedge clk); while (!rvalid);
    repeat (stall) begin
      @(posedge clk);
      check(rvalid, "rvalid dropped before rready");
    end
    data = rdata;
    check(rresp == 2'b00, "rresp");
    rready <= 1;
    @(posedge clk);
    rready <= 0;
  endtask

  task automatic read_check(input logic [15:0] addr, input string what);
    logic [31:0] value;
    logic [31:0] expected;
    axi_read(addr, value);
    expected = model_read(addr);
    check(value == expected, $sformatf("%s at 0x%04h: read 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  // Address lists
  logic [15:0] global_addrs[$];
  logic [ 6:0] ue_offsets  [$];

  function automatic void build_lists();
    global_addrs = {16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0018, 16'h0020, 16'h0024, 16'h0028, 16'h0030, 16'h0034};
    for (int i = 0; i < COUNTERS; i++) global_addrs.push_back(counter_addr(i));
    global_addrs.push_back(16'h001C);
    global_addrs.push_back(16'h002C);
    for (logic [15:0] a = 16'h0078; a <= 16'h0088; a += 4) global_addrs.push_back(a);
    global_addrs.push_back(16'h0800);
    for (int o = 0; o < 'h58; o += 4) ue_offsets.push_back(7'(o));
    ue_offsets.push_back(7'h58);
    ue_offsets.push_back(7'h7C);
  endfunction

  function automatic logic [15:0] ue_addr(input int u, input logic [6:0] offset);
    return UE_BASE + 16'(u * 128) + 16'(offset);
  endfunction

  // Interrupt shadow, checked in the irq_timing run
  // The register map has irq follow every cause by two cycles, and a write take effect in the first cycle of
  // its write response, where the settings bus is checked against it.
  bit irq_timing = 0;
  logic [4:1] shadow_sticky;
  logic [4:1] shadow_events;
  logic [4:0] shadow_enable;
  logic [15:0] shadow_awaddr;
  logic [31:0] shadow_wdata;
  logic [3:0] shadow_wstrb;
  logic shadow_bvalid;
  logic [2:0] shadow_cause;
  string shadow_change[2];
  logic shadow_ue_enable[UES];
  logic [15:0] shadow_cpl_read[UES];
  int unsigned shadow_known = 0;
  int unsigned irq_edges = 0;

  always @(posedge clk) begin
    logic [4:0] status;
    logic cause;
    logic response;
    logic settings_moved;
    string change;
    string what;
    if (!rst_n) begin
      // Every cause is 0 in reset, so irq is checked from the first cycle after it
      shadow_sticky <= 0;
      shadow_events <= 0;
      shadow_enable <= 0;
      shadow_bvalid <= 0;
      shadow_cause  <= 0;
      shadow_change <= '{"reset", "reset"};
      shadow_known  <= 2;
    end else begin
      logic [15:0] word;
      logic [4:1] sticky;
      logic [4:0] enable;
      sticky = shadow_sticky;
      enable = shadow_enable;
      response = bvalid && !shadow_bvalid;
      word = {shadow_awaddr[15:2], 2'b00};

      // Register values of this cycle, where an event of the cycle of its clear wins
      if (response && shadow_wstrb[0] && word == 16'h0020) sticky = sticky & ~shadow_wdata[4:1];
      if (response && shadow_wstrb[0] && word == 16'h0024) enable = shadow_wdata[4:0];
      sticky = sticky | shadow_events;
      status = {sticky, 1'b0};
      settings_moved = 0;
      for (int u = 0; u < UES; u++) begin
        if (cfg_bus.ue_enable[u] && stat_bus.cpl_idx[u] != cfg_bus.cpl_read[u]) status[0] = 1;
        if (cfg_bus.ue_enable[u] != shadow_ue_enable[u] || cfg_bus.cpl_read[u] != shadow_cpl_read[u]) settings_moved = 1;
      end
      cause = |(status & enable);
      if (response && word == 16'h0024) change = "IRQ_ENABLE";
      else if (response && word == 16'h0020) change = "IRQ_STATUS by a clear";
      else if (shadow_events != 0) change = "IRQ_STATUS by an event";
      else change = "the completion cause";

      if (irq_timing && shadow_known > 0)
        check(!settings_moved || response, $sformatf("cycle %0d: UE_ENABLE or CPL_READ moved outside the first cycle of a write response",
                                                     cycles));
      if (irq_timing && shadow_known >= 2) begin
        what = "";
        if (irq !== shadow_cause[1]) begin
          if (shadow_cause[1] != shadow_cause[2])
            what = $sformatf("cycle %0d: irq %b, expected %b two cycles after the change of %s in cycle %0d", cycles, irq, shadow_cause[1],
                             shadow_change[1], cycles - 2);
          else if (shadow_cause[0] != shadow_cause[1])
            what = $sformatf("cycle %0d: irq %b, expected %b until two cycles after the change of %s in cycle %0d", cycles, irq, shadow_cause[1],
                             shadow_change[0], cycles - 1);
          else what = $sformatf("cycle %0d: irq %b, while its cause has been %b for three cycles", cycles, irq, shadow_cause[1]);
        end
        check(irq === shadow_cause[1], what);
        if (shadow_known >= 3 && shadow_cause[1] != shadow_cause[2]) irq_edges <= irq_edges + 1;
      end

      shadow_sticky <= sticky;
      shadow_enable <= enable;
      shadow_events <= {stat_bus.ev_mem_err || stat_bus.ev_sb_write_err, stat_bus.ev_job_rejected,
                        stat_bus.ev_result_write_err || stat_bus.ev_uci_write_err, stat_bus.ev_cpl_write_err};
      shadow_cause  <= {shadow_cause[1:0], cause};
      shadow_change <= '{change, shadow_change[0]};
      shadow_bvalid <= bvalid;
      shadow_known  <= shadow_known + 1;
    end
    if (awvalid && awready) shadow_awaddr <= awaddr;
    if (wvalid && wready) begin
      shadow_wdata <= wdata;
      shadow_wstrb <= wstrb;
    end
    for (int u = 0; u < UES; u++) begin
      shadow_ue_enable[u] <= cfg_bus.ue_enable[u];
      shadow_cpl_read[u]  <= cfg_bus.cpl_read[u];
    end
  end

  // Stat drive
  // Event lines, changed only on the falling edge so that every simulator sees one rising edge per pulse
  logic [COUNTERS-1:0] ev_drive;
  logic ev_result_write_err_drive;
  logic ev_sb_write_err_drive;
  logic ev_uci_write_err_drive;
  logic [UE_W-1:0] cpl_err_ue_drive;
  logic [15:0] cpl_err_slot_drive;

  assign stat_bus.ev_job_accepted = ev_drive[0];
  assign stat_bus.ev_job_rejected = ev_drive[1];
  assign stat_bus.ev_tb_pass = ev_drive[2];
  assign stat_bus.ev_tb_fail = ev_drive[3];
  assign stat_bus.ev_cb_pass = ev_drive[4];
  assign stat_bus.ev_cb_fail = ev_drive[5];
  assign stat_bus.ev_deadline_abort = ev_drive[6];
  assign stat_bus.ev_eviction = ev_drive[7];
  assign stat_bus.ev_mem_err = ev_drive[8];
  assign stat_bus.ev_cpl_write_err = ev_drive[9];
  assign stat_bus.ev_uci_incomplete = ev_drive[CNT_UCI];

  for (genvar slice = 0; slice < ENGINES; slice++) begin : g_slice_events
    localparam int unsigned FIRST = ENGINE_FIRST + 4 * slice;

    assign stat_bus.ev_engine_busy[slice] = ev_drive[FIRST];
    assign stat_bus.ev_engine_issue[slice] = ev_drive[FIRST+1];
    assign stat_bus.ev_engine_multi[slice] = ev_drive[FIRST+2];
    assign stat_bus.ev_engine_multi_issue[slice] = ev_drive[FIRST+3];
  end

  assign stat_bus.ev_result_write_err = ev_result_write_err_drive;
  assign stat_bus.ev_sb_write_err = ev_sb_write_err_drive;
  assign stat_bus.ev_uci_write_err = ev_uci_write_err_drive;
  assign stat_bus.cpl_err_ue = cpl_err_ue_drive;
  assign stat_bus.cpl_err_slot = cpl_err_slot_drive;

  task automatic stat_quiet();
    ev_drive = '0;
    ev_result_write_err_drive = 0;
    ev_sb_write_err_drive = 0;
    ev_uci_write_err_drive = 0;
    cpl_err_ue_drive = 0;
    cpl_err_slot_drive = 0;
  endtask

  task automatic stat_clear_tables();
    for (int u = 0; u < UES; u++) begin
      stat_bus.desc_cons[u] = 0;
      stat_bus.tags_held[u] = 0;
      stat_bus.cpl_idx[u]   = 0;
    end
  endtask

  // Drive one event line for a cycle by counter index
  task automatic pulse_event(input int index, input logic [UE_W-1:0] ue, input logic [15:0] slot);
    @(negedge clk);
    ev_drive[index] = 1;
    cpl_err_ue_drive = ue;
    cpl_err_slot_drive = slot;
    @(negedge clk);
    ev_drive[index]  = 0;
    m_counter[index] = m_counter[index] + 1;
    case (index)
      1: m_irq_sticky[3] = 1;
      8: m_irq_sticky[4] = 1;
      9: begin
        m_irq_sticky[1] = 1;
        m_cpl_err_valid = 1;
        m_cpl_err_ue = ue;
        m_cpl_err_slot = slot;
      end
      default: ;
    endcase
  endtask

  // Event kinds beyond the counter indices
  localparam int EVENT_RESULT_WRITE_ERR = -1;
  localparam int EVENT_SB_WRITE_ERR = -2;
  localparam int EVENT_UCI_WRITE_ERR = -3;

  task automatic drive_event(input int kind, input logic level);
    if (kind == EVENT_RESULT_WRITE_ERR) ev_result_write_err_drive = level;
    else if (kind == EVENT_SB_WRITE_ERR) ev_sb_write_err_drive = level;
    else if (kind == EVENT_UCI_WRITE_ERR) ev_uci_write_err_drive = level;
    else ev_drive[kind] = level;
  endtask

  function automatic void model_event(input int kind, input logic [UE_W-1:0] ue, input logic [15:0] slot);
    case (kind)
      EVENT_RESULT_WRITE_ERR, EVENT_UCI_WRITE_ERR: m_irq_sticky[2] = 1;
      EVENT_SB_WRITE_ERR: begin
        m_counter[8]++;
        m_irq_sticky[4] = 1;
      end
      default: begin
        m_counter[kind]++;
        if (kind == 1) m_irq_sticky[3] = 1;
        if (kind == 8) m_irq_sticky[4] = 1;
        if (kind == 9) begin
          m_irq_sticky[1] = 1;
          m_cpl_err_valid = 1;
          m_cpl_err_ue = ue;
          m_cpl_err_slot = slot;
        end
      end
    endcase
  endfunction

  // A write whose address and data arrive together on an idle port, with an event in the cycle in which the
  // write is performed, the cycle before its response starts
  task automatic write_with_event(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb, input int kind,
                                  input logic [UE_W-1:0] ue, input logic [15:0] slot);
    @(negedge clk);
    check(awready && wready && !bvalid, "port idle before a write that meets an event");
    awvalid = 1;
    awaddr = addr;
    wvalid = 1;
    wdata = data;
    wstrb = strb;
    cpl_err_ue_drive = ue;
    cpl_err_slot_drive = slot;
    @(negedge clk);
    awvalid = 0;
    wvalid = 0;
    drive_event(kind, 1);
    check(!bvalid, "no response in the cycle of the write");
    @(negedge clk);
    drive_event(kind, 0);
    check(bvalid, "response in the cycle after the event");
    bready = 1;
    @(negedge clk);
    bready = 0;
    model_write(addr, data, strb);
    model_event(kind, ue, slot);
  endtask

  // Counter preset. The ports can't bring a counter near its end within a test, so it is forced for a cycle.
  event preset_go;
  int preset_index;
  logic [31:0] preset_value;

  for (genvar i = 0; i < COUNTERS; i++) begin : g_preset
    always @(preset_go) begin
      if (preset_index == i) begin
        force dut.counter[i] = preset_value;
        @(posedge clk);
        release dut.counter[i];
      end
    end
  end

  task automatic preset_counter(input int index, input logic [31:0] value);
    @(negedge clk);
    preset_index = index;
    preset_value = value;
    ->preset_go;
    @(negedge clk);
    m_counter[index] = value;
  endtask

  // Cases
  task automatic case_reset_values();
    for (int i = 0; i < global_addrs.size(); i++) read_check(global_addrs[i], "reset value");
    for (int u = 0; u < UES; u++) begin
      foreach (ue_offsets[i]) read_check(ue_addr(u, ue_offsets[i]), $sformatf("UE %0d reset value", u));
    end
    read_check(ue_addr(UES, 7'h00), "first UE block beyond the build");
    read_check(ue_addr(UES, 7'h10), "UE block beyond the build");
    read_check(16'hFFFC, "top of the map");
    check_cfg();
  endtask

  task automatic case_random_access(input int count);
    logic [15:0] addr;
    for (int n = 0; n < count; n++) begin
      int kind = $urandom_range(0, 9);
      int u = $urandom_range(0, UES + 1);
      logic [3:0] strb = 4'($urandom);
      if ($urandom_range(0, 3) == 0) strb = 4'hF;
      if (kind < 6) addr = ue_addr(u, ue_offsets[$urandom_range(0, ue_offsets.size()-1)]);
      else addr = global_addrs[$urandom_range(0, global_addrs.size()-1)];
      addr[1:0] = 2'($urandom);
      if ($urandom_range(0, 2) == 0) begin
        logic [31:0] value = $urandom;
        if (addr[6:0] == 7'h14 || addr[6:0] == 7'h30) value = $urandom_range(0, 12);
        if (addr[6:0] == 7'h10 || addr[6:0] == 7'h28) value = $urandom_range(0, 16);
        if (addr[6:0] == 7'h00 && kind < 6) value = $urandom_range(0, 1);
        axi_write(addr, value, strb, $urandom_range(0, 2));
      end else begin
        read_check(addr, "random access");
      end
      if (n % 64 == 0) begin
        @(negedge clk);
        for (int v = 0; v < UES; v++) begin
          stat_bus.tags_held[v] = ($urandom_range(0, 3) == 0) ? 3'($urandom_range(1, 4)) : 3'd0;
          stat_bus.desc_cons[v] = 16'($urandom);
          stat_bus.cpl_idx[v]   = 16'($urandom_range(0, 3));
        end
        repeat (3) @(posedge clk);
      end
    end
    repeat (3) @(posedge clk);
    check_cfg();
  endtask

  // Write protection and range rules on one UE
  task automatic case_ring_protection();
    int u = $urandom_range(0, UES - 1);
    logic [31:0] value;
    stat_clear_tables();
    axi_write(ue_addr(u, 7'h00), 0, 4'hF, 0);
    axi_write(ue_addr(u, 7'h10), 8, 4'hF, 1);
    axi_write(ue_addr(u, 7'h28), 4, 4'hF, 2);
    axi_write(ue_addr(u, 7'h08), 32'h1234_5678, 4'hF, 0);
    axi_write(ue_addr(u, 7'h20), 32'h8765_4321, 4'hF, 0);
    read_check(ue_addr(u, 7'h08), "desc base low bits read 0");
    read_check(ue_addr(u, 7'h20), "cpl base low bits read 0");
    axi_write(ue_addr(u, 7'h14), 8, 4'hF, 0);
    read_check(ue_addr(u, 7'h14), "DESC_PROD at the ring size is ignored");
    axi_write(ue_addr(u, 7'h14), 7, 4'hF, 0);
    read_check(ue_addr(u, 7'h14), "DESC_PROD inside the ring");
    axi_write(ue_addr(u, 7'h30), 5, 4'hF, 0);
    read_check(ue_addr(u, 7'h30), "CPL_READ beyond the ring is ignored");
    axi_write(ue_addr(u, 7'h30), 3, 4'hF, 0);
    read_check(ue_addr(u, 7'h30), "CPL_READ inside the ring");
    axi_write(ue_addr(u, 7'h00), 1, 4'hF, 0);
    axi_write(ue_addr(u, 7'h10), 32, 4'hF, 0);
    axi_write(ue_addr(u, 7'h28), 32, 4'hF, 0);
    axi_write(ue_addr(u, 7'h08), 32'hFFFF_FFC0, 4'hF, 0);
    axi_write(ue_addr(u, 7'h24), 32'hFF, 4'hF, 0);
    axi_read(ue_addr(u, 7'h10), value);
    check(value == 8, "DESC_SIZE locked while enabled");
    read_check(ue_addr(u, 7'h28), "CPL_SIZE locked while enabled");
    read_check(ue_addr(u, 7'h08), "DESC_BASE locked while enabled");
    read_check(ue_addr(u, 7'h24), "CPL_BASE locked while enabled");
    axi_write(ue_addr(u, 7'h00), 0, 4'hF, 0);
    stat_bus.tags_held[u] = 2;
    @(posedge clk);
    axi_write(ue_addr(u, 7'h10), 32, 4'hF, 0);
    axi_read(ue_addr(u, 7'h10), value);
    check(value == 8, "DESC_SIZE locked while busy");
    read_check(ue_addr(u, 7'h1C), "UE_STATUS busy");
    stat_bus.tags_held[u] = 0;
    @(posedge clk);
    axi_write(ue_addr(u, 7'h10), 32, 4'hF, 0);
    axi_read(ue_addr(u, 7'h10), value);
    check(value == 32, "DESC_SIZE writable when idle and disabled");
    axi_write(ue_addr(u, 7'h00), 1, 4'hF, 0);
    check_cfg();
  endtask

  // Soft-buffer format of UE_CFG, alone and under strobes, with scale and weight unchanged
  task automatic case_sb_format();
    int u = $urandom_range(0, UES - 1);
    logic [31:0] value;
    axi_write(ue_addr(u, 7'h04), 32'h0001_2A05, 4'hF, 0);
    axi_read(ue_addr(u, 7'h04), value);
    check(value == 32'h0001_2A05, "UE_CFG with the 4-bit format");
    check(cfg_bus.sb_format[u] == 1'b1, "cfg.sb_format set");
    axi_write(ue_addr(u, 7'h04), 32'hFFFE_FFFF, 4'h4, 1);
    axi_read(ue_addr(u, 7'h04), value);
    check(value == 32'h0000_2A05, "UE_CFG format cleared by its byte alone");
    check(cfg_bus.sb_format[u] == 1'b0, "cfg.sb_format cleared");
    axi_write(ue_addr(u, 7'h04), 32'hFFFF_FFFF, 4'hB, 2);
    axi_read(ue_addr(u, 7'h04), value);
    check(value == 32'h0000_FF07, "UE_CFG byte 2 not strobed keeps the 8-bit format");
    axi_write(ue_addr(u, 7'h04), 32'h0001_0000, 4'h4, 0);
    read_check(ue_addr(u, 7'h04), "UE_CFG format set by its byte alone");
    check_cfg();
  endtask

  // Strobes on a full 32-bit register
  task automatic case_strobes();
    logic [31:0] value;
    axi_write(16'h0018, 32'h0000_0000, 4'hF, 0);
    for (int s = 0; s < 16; s++) begin
      axi_write(16'h0018, {4{8'(s + 8'h11)}}, 4'(s), $urandom_range(0, 2));
      read_check(16'h0018, $sformatf("DEADLINE_HORIZON after strobe %b", 4'(s)));
    end
    axi_read(16'h0018, value);
    check(value == m_horizon, "strobe sequence");
    axi_write(16'h0008, 1, 4'h0, 0);
    read_check(16'h0008, "CTRL with no strobe");
    axi_write(16'h0008, 1, 4'h1, 0);
    read_check(16'h0008, "CTRL enable");
  endtask

  // Order of address and data, with the response and read data held back
  task automatic case_ordering();
    for (int n = 0; n < 30; n++) begin
      int order = n % 3;
      int u = $urandom_range(0, UES - 1);
      logic [31:0] value = $urandom;
      b_stall_max = (n < 15) ? 0 : 12;
      r_stall_max = (n < 15) ? 0 : 12;
      axi_write(ue_addr(u, 7'h48), value, 4'hF, order);
      read_check(ue_addr(u, 7'h48), $sformatf("RES_BASE_LO after order %0d", order));
    end
    b_stall_max = 3;
    r_stall_max = 3;
  endtask

  // A read and a write in flight together
  task automatic case_concurrent();
    for (int n = 0; n < 20; n++) begin
      int u = $urandom_range(0, UES - 1);
      logic [31:0] value = $urandom;
      logic [31:0] expected = model_read(ue_addr(u, 7'h50));
      logic [31:0] got;
      fork
        begin
          int gap = $urandom_range(0, 3);
          fork
            send_aw(ue_addr(u, 7'h40), gap);
            send_w(value, 4'hF, 3 - gap);
            take_b();
          join
        end
        axi_read(ue_addr(u, 7'h50), got);
      join
      model_write(ue_addr(u, 7'h40), value, 4'hF);
      check(got == expected, "read beside a write");
      read_check(ue_addr(u, 7'h40), "write beside a read");
    end
  endtask

  // Counters count events and clear on a write
  task automatic case_counters();
    int repeats[COUNTERS];
    for (int i = 0; i < COUNTERS; i++) begin
      axi_write(counter_addr(i), 32'hFFFF_FFFF, 4'(1 << $urandom_range(0, 3)), 0);
      repeats[i] = $urandom_range(1, 40);
    end
    for (int i = 0; i < COUNTERS; i++) begin
      for (int k = 0; k < repeats[i]; k++) begin
        pulse_event(i, UE_W'($urandom), 16'($urandom));
        if ($urandom_range(0, 3) == 0) @(posedge clk);
      end
    end
    repeat (2) @(posedge clk);
    for (int i = 0; i < COUNTERS; i++) read_check(counter_addr(i), $sformatf("counter %0d", i));
    for (int i = 0; i < COUNTERS; i++) begin
      axi_write(counter_addr(i), 0, 4'h2, $urandom_range(0, 2));
      read_check(counter_addr(i), $sformatf("counter %0d cleared", i));
    end

    // Several events on one cycle, every engine counter of every slice
    for (int k = 0; k < 5; k++) begin
      @(negedge clk);
      for (int i = ENGINE_FIRST; i < CNT_UCI; i++) ev_drive[i] = 1;
      @(negedge clk);
      for (int i = ENGINE_FIRST; i < CNT_UCI; i++) begin
        ev_drive[i] = 0;
        m_counter[i]++;
      end
    end
    @(posedge clk);
    for (int i = ENGINE_FIRST; i < CNT_UCI; i++) read_check(counter_addr(i), $sformatf("counter %0d with simultaneous events", i));

    // Slice 0 and slice 1 counting while a slice 1 counter is cleared
    if (BUILD_ENGINES > 1) begin
      int busy0 = ENGINE_FIRST;
      int busy1 = ENGINE_FIRST + 4;
      int issue1 = ENGINE_FIRST + 5;
      for (int k = 0; k < 3; k++) begin
        fork
          axi_write(counter_addr(busy1), 0, 4'hF, 0);
          begin
            @(negedge clk);
            ev_drive[busy0] = 1;
            ev_drive[issue1] = 1;
            repeat (6) @(negedge clk);
            ev_drive[busy0] = 0;
            ev_drive[issue1] = 0;
          end
        join
        m_counter[busy0] += 6;
        m_counter[issue1] += 6;
        repeat (2) @(posedge clk);
        read_check(counter_addr(busy0), "slice 0 busy beside a slice 1 clear");
        read_check(counter_addr(busy1), "slice 1 busy after its clear");
        read_check(counter_addr(issue1), "slice 1 issue beside a slice 1 clear");
      end
    end
  endtask

  // Level once every path has settled
  task automatic irq_settle(input logic level, input string what);
    repeat (6) @(posedge clk);
    check(irq == level, what);
  endtask

  // No cause, every enable set
  task automatic irq_quiet();
    @(negedge clk);
    stat_clear_tables();
    for (int v = 0; v < UES; v++) begin
      if (m_ue_enable[v]) axi_write(ue_addr(v, 7'h00), 0, 4'hF, 0);
      if (m_cpl_read[v] != 0) begin
        stat_bus.cpl_idx[v] = m_cpl_read[v];
      end
    end
    axi_write(16'h0020, 32'h1E, 4'hF, 0);
    axi_write(16'h0024, 32'h1F, 4'hF, 0);
    irq_settle(0, "irq with no cause");
    read_check(16'h0020, "IRQ_STATUS quiet");
  endtask

  // Error causes and the level output. In the irq_timing run the shadow checks the cycle of every edge.
  task automatic case_irq_errors();
    int u = $urandom_range(0, UES - 1);
    int unsigned edges_before;
    irq_quiet();
    edges_before = irq_edges;

    // One at a time, each masked by its own enable bit. A UCI write error sets the result write error bit.
    for (int i = 0; i < 5; i++) begin
      int index = (i == 0) ? 9 : (i == 1) ? 1 : (i == 2) ? 8 : (i == 3) ? EVENT_RESULT_WRITE_ERR : EVENT_UCI_WRITE_ERR;
      int cause_bit = (i == 0) ? 1 : (i == 1) ? 3 : (i == 2) ? 4 : 2;
      if (index >= 0) pulse_event(index, UE_W'(u), 16'(i + 3));
      else begin
        @(negedge clk);
        drive_event(index, 1);
        @(negedge clk);
        drive_event(index, 0);
        model_event(index, UE_W'(u), 16'(i + 3));
      end
      irq_settle(1, $sformatf("irq after cause %0d", cause_bit));
      read_check(16'h0020, "IRQ_STATUS with a cause");
      read_check(16'h0028, "CPL_ERR");
      read_check(16'h0060, "memory error counter beside the cause");
      axi_write(16'h0024, 32'h1F & ~(32'h1 << cause_bit), 4'hF, 0);
      irq_settle(0, $sformatf("irq with cause %0d masked", cause_bit));
      axi_write(16'h0024, 32'h1F, 4'hF, 0);
      irq_settle(1, $sformatf("irq with cause %0d unmasked", cause_bit));
      axi_write(16'h0020, 32'h1F, 4'h1, 0);
      read_check(16'h0020, "IRQ_STATUS cleared");
      read_check(16'h0028, "CPL_ERR after clear");
      irq_settle(0, $sformatf("irq after clearing cause %0d", cause_bit));
    end

    // A cause that arrives with its clear stays set
    awvalid <= 1;
    awaddr  <= 16'h0020;
    wvalid  <= 1;
    wdata   <= 32'h10;
    wstrb   <= 4'hF;
    @(posedge clk);
    awvalid <= 0;
    wvalid  <= 0;
    @(negedge clk);
    ev_drive[8] = 1;
    @(negedge clk);
    ev_drive[8] = 0;
    do @(posedge clk); while (!bvalid);
    bready <= 1;
    @(posedge clk);
    bready <= 0;
    m_counter[8] += 1;
    m_irq_sticky[4] = 1;
    read_check(16'h0020, "MEM_ERR set in the cycle of its clear");
    axi_write(16'h0020, 32'h10, 4'hF, 0);

    // Soft-buffer write errors reported by the writer count as memory errors
    @(negedge clk);
    ev_sb_write_err_drive = 1;
    @(negedge clk);
    ev_sb_write_err_drive = 0;
    m_counter[8] += 1;
    m_irq_sticky[4] = 1;
    irq_settle(1, "irq after a soft-buffer write error");
    read_check(16'h0020, "MEM_ERR from a soft-buffer write error");
    read_check(16'h0060, "memory error counter after a soft-buffer write error");
    axi_write(16'h0020, 32'h10, 4'hF, 0);
    irq_settle(0, "irq after clearing MEM_ERR");
    if (irq_timing) check(irq_edges - edges_before == 24, $sformatf("%0d irq edges timed, expected 24", irq_edges - edges_before));
  endtask

  // Completion cause, which follows enabled UEs with unread entries
  task automatic case_irq_completion();
    int u = $urandom_range(0, UES - 1);
    int other = (u + 1) % UES;
    int unsigned edges_before;
    irq_quiet();
    edges_before = irq_edges;
    axi_write(ue_addr(u, 7'h28), 8, 4'hF, 0);
    axi_write(ue_addr(u, 7'h30), 0, 4'hF, 0);
    @(negedge clk);
    stat_bus.cpl_idx[u] = 1;
    irq_settle(0, "irq for a disabled UE");
    read_check(16'h0030, "CPL_PENDING_0 with a disabled UE");
    read_check(16'h0034, "CPL_PENDING_1 with a disabled UE");
    read_check(16'h0020, "IRQ_STATUS with a disabled UE");
    axi_write(ue_addr(u, 7'h00), 1, 4'hF, 0);
    irq_settle(1, "irq for an enabled UE");
    read_check(16'h0020, "IRQ_STATUS CPL");
    axi_write(16'h0020, 32'h1, 4'hF, 0);
    read_check(16'h0020, "IRQ_STATUS CPL is not W1C");
    axi_write(16'h0024, 32'h1E, 4'hF, 0);
    irq_settle(0, "irq with CPL masked");
    axi_write(16'h0024, 32'h1F, 4'hF, 0);
    irq_settle(1, "irq with CPL unmasked");
    axi_write(ue_addr(u, 7'h30), 1, 4'hF, 0);
    irq_settle(0, "irq after the ring is read");
    @(negedge clk);
    stat_bus.cpl_idx[u] = 5;
    stat_bus.cpl_idx[other] = 3;
    irq_settle(1, "irq after a new completion");
    read_check(16'h0030, "CPL_PENDING_0 with two UEs");
    read_check(16'h0034, "CPL_PENDING_1 with two UEs");
    axi_write(ue_addr(u, 7'h00), 0, 4'hF, 0);
    irq_settle(0, "irq after the UE is disabled");
    axi_write(ue_addr(u, 7'h00), 1, 4'hF, 0);
    irq_settle(1, "irq after the UE is enabled again");
    axi_write(ue_addr(u, 7'h30), 5, 4'hF, 0);
    irq_settle(0, "irq after the ring is read again");
    read_check(16'h0030, "CPL_PENDING_0 after read");
    read_check(16'h0034, "CPL_PENDING_1 after read");
    read_check(16'h0020, "IRQ_STATUS after read");
    if (irq_timing) check(irq_edges - edges_before == 8, $sformatf("%0d irq edges timed, expected 8", irq_edges - edges_before));
    @(negedge clk);
    stat_bus.cpl_idx[other] = m_cpl_read[other];
    axi_write(16'h0024, 32'h0, 4'hF, 0);
  endtask

  // Ring sizes below 2 are ignored, also when the strobes leave one, and the index of a ring without a size
  // can't move. Run from reset, where both sizes are 0.
  task automatic case_ring_sizes();
    int u = $urandom_range(0, UES - 1);
    logic [6:0] size_offsets[2] = '{7'h10, 7'h28};
    logic [6:0] index_offsets[2] = '{7'h14, 7'h30};
    logic [31:0] value;
    stat_clear_tables();
    for (int ring = 0; ring < 2; ring++) begin
      logic [15:0] size = ue_addr(u, size_offsets[ring]);
      logic [15:0] index = ue_addr(u, index_offsets[ring]);
      axi_read(size, value);
      check(value == 0, $sformatf("ring %0d size 0 after reset", ring));
      axi_write(index, 1, 4'hF, 0);
      axi_read(index, value);
      check(value == 0, $sformatf("ring %0d index can't move without a size", ring));
      for (int too_small = 0; too_small < 2; too_small++) begin
        axi_write(size, too_small, 4'hF, $urandom_range(0, 2));
        axi_read(size, value);
        check(value == 0, $sformatf("ring %0d size %0d ignored from reset", ring, too_small));
      end
      axi_write(size, 32'h0001_0001, 4'hF, 0);
      axi_read(size, value);
      check(value == 0, $sformatf("ring %0d size with bit 16 set ignored", ring));
      check_cfg();
      axi_write(size, 2, 4'hF, 0);
      axi_read(size, value);
      check(value == 2, $sformatf("ring %0d size 2 taken", ring));
      axi_write(index, 1, 4'hF, 0);
      read_check(index, $sformatf("ring %0d index inside a ring of 2", ring));
      axi_write(index, 2, 4'hF, 0);
      read_check(index, $sformatf("ring %0d index at the size of 2", ring));
      for (int too_small = 0; too_small < 2; too_small++) begin
        axi_write(size, too_small, 4'hF, $urandom_range(0, 2));
        axi_read(size, value);
        check(value == 2, $sformatf("ring %0d size %0d ignored over 2", ring, too_small));
      end
      axi_write(size, 32'h0000_0100, 4'hF, 0);
      axi_write(size, 32'h0000_0000, 4'h2, 0);
      axi_read(size, value);
      check(value == 32'h100, $sformatf("ring %0d size left at 0 by its high byte ignored", ring));
      axi_write(size, 32'h0000_0001, 4'h1, 0);
      axi_read(size, value);
      check(value == 32'h101, $sformatf("ring %0d size merged from its low byte", ring));
      axi_write(size, 32'h0000_0000, 4'h2, 0);
      axi_read(size, value);
      check(value == 32'h101, $sformatf("ring %0d size left at 1 by its high byte ignored", ring));
      axi_write(size, 32'h0000_0003, 4'h3, 0);
      read_check(size, $sformatf("ring %0d size 3", ring));
      check_cfg();
    end
    axi_write(ue_addr(u, 7'h00), 1, 4'hF, 0);
    axi_write(ue_addr(u, 7'h10), 1, 4'hF, 0);
    read_check(ue_addr(u, 7'h10), "DESC_SIZE below 2 while enabled");
    axi_write(ue_addr(u, 7'h00), 0, 4'hF, 0);
    check_cfg();
  endtask

  // Every counter wraps from its end to 0, forced near it
  task automatic case_counter_wrap();
    for (int i = 0; i < COUNTERS; i++) begin
      preset_counter(i, 32'hFFFF_FFFE);
      read_check(counter_addr(i), $sformatf("counter %0d preset", i));
      pulse_event(i, UE_W'($urandom), 16'($urandom));
      @(posedge clk);
      read_check(counter_addr(i), $sformatf("counter %0d at its end", i));
      pulse_event(i, UE_W'($urandom), 16'($urandom));
      pulse_event(i, UE_W'($urandom), 16'($urandom));
      @(posedge clk);
      read_check(counter_addr(i), $sformatf("counter %0d wrapped", i));
      check(m_counter[i] == 1, "counter model wrapped");
    end
  endtask

  // Clears and events in the same cycle, and writes without strobes, for every counter and IRQ_STATUS bit
  task automatic case_clear_races();
    int cause_kinds[6] = '{9, EVENT_RESULT_WRITE_ERR, 1, 8, EVENT_SB_WRITE_ERR, EVENT_UCI_WRITE_ERR};
    int cause_bits[6] = '{1, 2, 3, 4, 4, 2};
    for (int i = 0; i < COUNTERS; i++) begin
      logic [15:0] addr = counter_addr(i);
      repeat ($urandom_range(1, 4)) pulse_event(i, UE_W'($urandom), 16'($urandom));
      axi_write(addr, 32'hFFFF_FFFF, 4'h0, $urandom_range(0, 2));
      read_check(addr, $sformatf("counter %0d after a write without strobes", i));
      write_with_event(addr, 32'hFFFF_FFFF, 4'h0, i, UE_W'($urandom), 16'($urandom));
      read_check(addr, $sformatf("counter %0d after an event with a write without strobes", i));
      write_with_event(addr, 0, 4'(1 << $urandom_range(0, 3)), i, UE_W'($urandom), 16'($urandom));
      read_check(addr, $sformatf("counter %0d cleared in the cycle of an event", i));
      check(m_counter[i] == 1, $sformatf("counter %0d model reads 1", i));
    end
    for (int c = 0; c < 6; c++) begin
      logic [31:0] mask = 32'h1 << cause_bits[c];
      drive_event(cause_kinds[c], 0);
      @(negedge clk);
      cpl_err_ue_drive = UE_W'($urandom);
      cpl_err_slot_drive = 16'($urandom);
      drive_event(cause_kinds[c], 1);
      @(negedge clk);
      drive_event(cause_kinds[c], 0);
      model_event(cause_kinds[c], cpl_err_ue_drive, cpl_err_slot_drive);
      axi_write(16'h0020, 32'h1F, 4'h0, $urandom_range(0, 2));
      read_check(16'h0020, $sformatf("IRQ_STATUS bit %0d after a write without strobes", cause_bits[c]));
      read_check(16'h0028, "CPL_ERR after a write without strobes");
      write_with_event(16'h0020, 32'h1F, 4'h0, cause_kinds[c], UE_W'($urandom), 16'($urandom));
      read_check(16'h0020, $sformatf("IRQ_STATUS bit %0d after an event with a write without strobes", cause_bits[c]));
      write_with_event(16'h0020, mask, 4'h1, cause_kinds[c], UE_W'($urandom), 16'($urandom));
      read_check(16'h0020, $sformatf("IRQ_STATUS bit %0d set in the cycle of its clear", cause_bits[c]));
      read_check(16'h0028, "CPL_ERR of an event in the cycle of its clear");
      write_with_event(16'h0020, 32'h1E & ~mask, 4'h1, cause_kinds[c], UE_W'($urandom), 16'($urandom));
      read_check(16'h0020, $sformatf("IRQ_STATUS bit %0d set beside the clear of the others", cause_bits[c]));
      axi_write(16'h0020, 32'h1E, 4'hF, 0);
      read_check(16'h0020, "IRQ_STATUS cleared");
      read_check(16'h0028, "CPL_ERR cleared");
    end
    for (int i = 0; i < COUNTERS; i++) read_check(counter_addr(i), $sformatf("counter %0d after the races", i));
  endtask

  // Cycle counter; the high word is the one latched by the last low-word read
  logic [63:0] cycle_forced;

  task automatic case_cycle();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] start;
    start = cfg_bus.cycle;
    check(start + 2 >= 64'(cycles - reset_end_cycle) && start <= 64'(cycles - reset_end_cycle) + 2, $sformatf(
          "cycle counter %0d against %0d cycles since reset", start, cycles - reset_end_cycle));
    axi_read(16'h0010, low);
    check(low > start[31:0] && low < start[31:0] + 10, "CYCLE_LO runs");
    force dut.cycle = 64'h0000_0001_FFFF_FFF0;
    @(posedge clk);
    release dut.cycle;
    axi_read(16'h0010, low);
    axi_read(16'h0014, high);
    check(high == 1 && low >= 32'hFFFF_FFF0, $sformatf("CYCLE_HI latched before the carry: %h %h", high, low));
    repeat (20) @(posedge clk);
    axi_read(16'h0014, high);
    check(high == 1, "CYCLE_HI holds without a CYCLE_LO read");
    check(cfg_bus.cycle[63:32] == 2, "counter carried into the high word");
    axi_read(16'h0010, low);
    axi_read(16'h0014, high);
    check(high == 2 && low < 64, $sformatf("CYCLE_HI after the carry: %h %h", high, low));

    // Low-word reads that land on every cycle around the wrap. Each pair must give the counter of one cycle,
    // within the cycles since the force. The force is held over two edges, so that the registered carry comes
    // from the forced value and not from the counter before it.
    for (int k = 0; k < 14; k++) begin
      int unsigned forced_at;
      cycle_forced = 64'h0000_0005_FFFF_FFFD - 64'(k);
      @(negedge clk);
      force dut.cycle = cycle_forced;
      repeat (2) @(posedge clk);
      release dut.cycle;
      forced_at = cycles;
      axi_read(16'h0010, low);
      axi_read(16'h0014, high);
      check({high, low} > cycle_forced && {high, low} <= cycle_forced + 64'(cycles - forced_at) + 2, $sformatf(
            "CYCLE_HI and CYCLE_LO %h %h from a counter forced to %h %0d cycles before", high, low, cycle_forced, cycles - forced_at));
    end
  endtask

  // Reset in the middle of accesses, then an access in the first cycle after reset
  task automatic case_reset_mid_access();
    logic [31:0] value;
    int u = $urandom_range(0, UES - 1);

    // Address taken, data still missing
    awvalid <= 1;
    awaddr  <= ue_addr(u, 7'h48);
    @(posedge clk);
    while (!awready) @(posedge clk);
    awvalid <= 0;
    rst_n   <= 0;
    wvalid  <= 1;
    wdata   <= 32'hDEAD_BEE0;
    wstrb   <= 4'hF;
    repeat (3) @(posedge clk);
    wvalid <= 0;
    rst_n  <= 1;
    @(posedge clk);
    model_reset();
    stat_clear_tables();
    repeat (2) @(posedge clk);
    check(!bvalid, "no response for a write cut by reset");
    read_check(ue_addr(u, 7'h48), "write cut by reset has no effect");

    // Response held back when reset comes
    fork
      send_aw(16'h0018, 0);
      send_w(32'h0123_4567, 4'hF, 0);
    join
    while (!bvalid) @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    check(!bvalid, "bvalid dropped in reset");
    rst_n <= 1;
    @(posedge clk);
    model_reset();
    repeat (3) @(posedge clk);
    check(!bvalid, "no stale response after reset");
    read_check(16'h0018, "register after reset in the response phase");

    // Read data held back when reset comes
    arvalid <= 1;
    araddr  <= 16'h0000;
    do @(posedge clk); while (!arready);
    arvalid <= 0;
    while (!rvalid) @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    check(!rvalid, "rvalid dropped in reset");
    rst_n <= 1;
    @(posedge clk);
    repeat (3) @(posedge clk);
    check(!rvalid, "no stale read data after reset");

    // Requests waiting through reset are taken in the first cycle after it
    rst_n   <= 0;
    awvalid <= 1;
    awaddr  <= ue_addr(u, 7'h50);
    wvalid  <= 1;
    wdata   <= 32'hCAFE_F00D;
    wstrb   <= 4'hF;
    arvalid <= 1;
    araddr  <= 16'h0018;
    repeat (4) @(posedge clk);
    check(!awready && !wready && !arready, "ready in reset");
    rst_n <= 1;
    #1;
    check(awready && wready && arready, "ready in the first cycle after reset");
    @(posedge clk);
    model_reset();
    stat_clear_tables();
    reset_end_cycle = cycles;
    awvalid <= 0;
    wvalid  <= 0;
    arvalid <= 0;
    bready  <= 1;
    rready  <= 1;
    while (!(bvalid && rvalid)) @(posedge clk);
    check(rdata == 32'h4000_0000, "read in the first cycle after reset");
    @(posedge clk);
    bready <= 0;
    rready <= 0;
    model_write(ue_addr(u, 7'h50), 32'hCAFE_F00D, 4'hF);
    read_check(ue_addr(u, 7'h50), "write in the first cycle after reset");
    check_cfg();
  endtask

  initial begin
    int seed;
    string only_case;
    idle_port();
    stat_quiet();
    stat_clear_tables();
    build_lists();
    model_reset();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    reset_end_cycle = cycles;

    // The exact interrupt timing has a run of its own. Each case is a statement of its own here, because the
    // coverage build inlines every task and can only split the main sequence between statements.
    if ($value$plusargs("case=%s", only_case)) begin
      if (only_case != "irq_timing") $fatal(1, "FAIL: unknown case %s", only_case);
      irq_timing = 1;
    end
    if (!irq_timing) $display("case reset values");
    if (!irq_timing) case_reset_values();
    if (!irq_timing) $display("case ring sizes");
    if (!irq_timing) case_ring_sizes();
    if (!irq_timing) $display("case cycle counter");
    if (!irq_timing) case_cycle();
    if (!irq_timing) $display("case strobes");
    if (!irq_timing) case_strobes();
    if (!irq_timing) $display("case ordering and back-pressure");
    if (!irq_timing) case_ordering();
    if (!irq_timing) $display("case concurrent read and write");
    if (!irq_timing) case_concurrent();
    if (!irq_timing) $display("case ring protection");
    if (!irq_timing) case_ring_protection();
    if (!irq_timing) $display("case soft-buffer format");
    if (!irq_timing) case_sb_format();
    if (!irq_timing) $display("case random access");
    if (!irq_timing) case_random_access(1500);
    if (!irq_timing) $display("case counters");
    if (!irq_timing) case_counters();
    if (!irq_timing) $display("case counter wrap");
    if (!irq_timing) case_counter_wrap();
    if (!irq_timing) $display("case clears meeting events");
    if (!irq_timing) case_clear_races();
    $display("case interrupt");
    case_irq_errors();
    case_irq_completion();
    if (!irq_timing) $display("case reset in mid-access");
    if (!irq_timing) case_reset_mid_access();
    $display("case random access, second pass");
    case_random_access(300);

    if (errors != 0) begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "register test failed");
    end
    $display("PASS: %0d checks, UES %0d, engines %0d", checks, UES, BUILD_ENGINES);
    $finish;
  end

endmodule
