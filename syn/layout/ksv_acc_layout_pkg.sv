// Reduced configuration of the ksv_acc layout run.
package ksv_acc_layout_pkg;
  import ksv_pkg::*;

  function automatic ksv_cfg_t acc_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.NumOpenRows = 32;
    cfg.ElemWidth   = 65;
    return cfg;
  endfunction

  // Every RAM of the unit is on macros in the full build. The smallest here is a lane bank
  // (32 x 65).
  localparam int unsigned AccRamFlopMaxBits = 1024;

endpackage
