// Register settings seen by the units
interface ly_cfg_if;
  import ly_pkg::*;

  logic enable;
  logic [CYCLE_W-1:0] cycle;
  logic [DEADLINE_W-1:0] deadline_horizon;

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

  modport reg_side(
      output enable,
      output cycle,
      output deadline_horizon,
      output ue_enable,
      output desc_base,
      output desc_size,
      output desc_prod,
      output cpl_base,
      output cpl_size,
      output cpl_read,
      output scale,
      output weight,
      output sb_format,
      output sb_base,
      output sb_limit,
      output res_base,
      output res_limit
  );
  modport unit(
      input enable,
      input cycle,
      input deadline_horizon,
      input ue_enable,
      input desc_base,
      input desc_size,
      input desc_prod,
      input cpl_base,
      input cpl_size,
      input cpl_read,
      input scale,
      input weight,
      input sb_format,
      input sb_base,
      input sb_limit,
      input res_base,
      input res_limit
  );
endinterface
