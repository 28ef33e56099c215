// Reduced ksv_acc configuration shared by the layout wrappers of the unit and of its modules.
package ksv_acc_layout_pkg;
  import ksv_pkg::*;

  typedef struct packed {
    int unsigned slots;
    int unsigned lanes;
    int unsigned width;
    int unsigned pending_bits;
  } acc_module_params_t;

  function automatic ksv_cfg_t acc_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.NumOpenRows = 32;
    cfg.ElemWidth   = 130;
    return cfg;
  endfunction

  // MODULE PARAMETERS
  // These repeat how ksv_acc derives the parameters of its modules from Cfg. The acc_layout
  // testbench build compares them with the instances inside the unit at time 0.
  function automatic acc_module_params_t acc_module_params(bit lite);
    acc_module_params_t params;
    params.slots = acc_layout_cfg(lite).NumOpenRows;
    params.lanes = acc_layout_cfg(lite).Lanes;
    params.width = acc_layout_cfg(lite).ElemWidth;
    params.pending_bits = 12;
    return params;
  endfunction

endpackage
