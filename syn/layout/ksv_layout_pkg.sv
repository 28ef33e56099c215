// Reduced configurations of the layout runs that are split into module runs.
package ksv_layout_pkg;
  import ksv_pkg::*;
  import ksv_coef_pkg::*;

  // KSV_COEF
  function automatic ksv_cfg_t coef_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.CoefLines = 256;
    cfg.ElemWidth = 72;
    return cfg;
  endfunction

  // Parameters that ksv_coef derives for its modules. The lookup count covers
  // the four-entry lookup FIFO of ksv_coef, and the fill registers read the
  // full beat of axi_rd_rsp_t.
  localparam int unsigned CoefLookupCountBits = $clog2(4 + 1);
  localparam int unsigned CoefFillBeatBits = AxiDataBits;

  function automatic int unsigned coef_lookup_sets(bit lite);
    return coef_sets(coef_layout_cfg(lite).CoefLines);
  endfunction

  function automatic int unsigned coef_fill_hold_max(bit lite);
    return coef_layout_cfg(lite).NumTags + HoldSlack;
  endfunction

  // KSV_GATHER
  function automatic ksv_cfg_t gather_layout_cfg(bit lite);
    ksv_cfg_t cfg = lite ? KsvLiteCfg : KsvFullCfg;
    cfg.NumTags = 64;
    cfg.WitnessCacheLines = 512;
    cfg.ElemWidth = 33;
    return cfg;
  endfunction

  // The beat holds one line of two 8-byte element slots, as the 512-bit beat
  // of the full build holds two 32-byte slots.
  localparam int unsigned GatherBeatBits = 128;

  // Parameters that ksv_gather derives for its modules
  function automatic int unsigned gather_line_bits(bit lite);
    return $clog2(gather_layout_cfg(lite).WitnessCacheLines / 2);
  endfunction

  function automatic int unsigned gather_slot_bits(bit lite);
    int unsigned slot_width = 8 << $clog2((gather_layout_cfg(lite).ElemWidth + 7) / 8);
    return $clog2(GatherBeatBits / slot_width);
  endfunction

  function automatic int unsigned gather_dispatch_coef_bits(bit lite, bit mont);
    return mont ? gather_layout_cfg(lite).ElemWidth : SmallBits;
  endfunction

  function automatic int unsigned gather_dispatch_credits(bit mont);
    return mont ? MontIntakeDepth : SmallIntakeDepth;
  endfunction

  function automatic int unsigned gather_dispatch_interval(bit mont);
    return mont ? 2 : 1;
  endfunction

  // Entry as ksv_gather carries it to its modules. Both builds reduce the
  // element to the same width, so one type serves both.
  function automatic int unsigned gather_coef_width();
    int unsigned width = gather_layout_cfg(1'b0).ElemWidth;
    return (width > SmallBits) ? width : SmallBits;
  endfunction

  localparam int unsigned GatherCoefWidth = gather_coef_width();

  typedef struct packed {
    row_t                       row;
    matrix_e                    matrix;
    col_t                       column;
    logic                       is_table;
    logic                       pending;
    fill_idx_t                  fill;
    logic                       fill_gen;
    logic [GatherCoefWidth-1:0] coef;
  } gather_entry_t;

endpackage
