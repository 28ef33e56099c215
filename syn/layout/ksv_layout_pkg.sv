// Reduced configurations of the ksv_coef and ksv_gather layout runs.
package ksv_layout_pkg;
  import ksv_pkg::*;

  // KSV_COEF
  function automatic ksv_cfg_t coef_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.CoefLines = 128;
    cfg.ElemWidth = 32;
    return cfg;
  endfunction

  // The tag RAMs (32 x 15) stay in flops and the data RAMs (32 x 32) go to macros, as in
  // the full build.
  localparam int unsigned CoefRamFlopMaxBits = 512;

  // Fill registers in use, of the 16 that the fill numbers can name
  localparam int unsigned CoefFills = 8;

  // KSV_GATHER
  function automatic ksv_cfg_t gather_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.NumTags = 32;
    cfg.WitnessCacheLines = 128;
    cfg.ElemWidth = 33;
    return cfg;
  endfunction

  // Every RAM of the unit is on macros in the full build. The smallest here is the line
  // RAM (64 x 28).
  localparam int unsigned GatherRamFlopMaxBits = 1024;

  // The beat holds one line of two 8-byte element slots, as the 512-bit beat
  // of the full build holds two 32-byte slots.
  localparam int unsigned GatherBeatBits = 128;

endpackage
