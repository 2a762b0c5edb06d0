package rdm_regs_map_pkg;

  // register map from the software header, through the C side
  import "DPI-C" function int rdm_reg_count();
  import "DPI-C" function string rdm_reg_name(input int i);
  import "DPI-C" function int rdm_reg_offset(input int i);
  import "DPI-C" function int rdm_reg_access(input int i);
  import "DPI-C" function int rdm_reg_kind(input int i);
  import "DPI-C" function int rdm_reg_writable(input int i);
  import "DPI-C" function int rdm_reg_reset(
    input int i,
    input int gateway
  );
  import "DPI-C" function int rdm_reg_find(input string name);
  import "DPI-C" function int rdm_field(
    input string name,
    input int word,
    output int ok
  );
  import "DPI-C" function int rdm_coef_offset(input int k);
  import "DPI-C" function int rdm_coef_reset(input int k);
  import "DPI-C" function int rdm_coef_count();
  import "DPI-C" function int rdm_coef_width(input int k);
  import "DPI-C" function int rdm_cnt_count();
  import "DPI-C" function int rdm_cnt_offset(input int n);
  import "DPI-C" function string rdm_cnt_name(input int j);
  import "DPI-C" function int rdm_cnt_index(input int j);
  import "DPI-C" function int rdm_cnt_irq(input int n);
  import "DPI-C" function int rdm_const(input string name);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_W1P = 3;
  localparam int ACCESS_WC = 4;

  localparam int KIND_FIXED = 0;
  localparam int KIND_CONFIG = 1;
  localparam int KIND_DIRECT = 2;
  localparam int KIND_STATUS = 3;

endpackage
