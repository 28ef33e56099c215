// Three banked tile buffers shared by the load, the lanes and the store.
module ksv_ntt_tile
  import ksv_ntt_pkg::*;
#(
    parameter  ksv_ntt_cfg_t Cfg      = KsvNttCfg,
    localparam int unsigned  T        = Cfg.TileLog,
    localparam int unsigned  W        = Cfg.ElemWidth,
    localparam int unsigned  NumPorts = 2 * Cfg.NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input buf_phase_e [NumBuffers-1:0] buf_phase_i,
    input shape_t     [NumBuffers-1:0] buf_log_cols_i,

    input buf_idx_t              ld_wr_buffer_i,
    input logic     [1:0]        ld_wr_en_i,
    input logic     [1:0][T-1:0] ld_wr_addr_i,
    input logic     [1:0][W-1:0] ld_wr_data_i,

    input  buf_idx_t              st_rd_buffer_i,
    input  logic     [1:0]        st_rd_en_i,
    input  logic     [1:0][T-1:0] st_rd_addr_i,
    output logic     [1:0][W-1:0] st_rd_data_o,

    input  buf_idx_t                       ln_rd_buffer_i,
    input  logic     [NumPorts-1:0]        ln_rd_en_i,
    input  logic     [NumPorts-1:0][T-1:0] ln_rd_addr_i,
    output logic     [NumPorts-1:0][W-1:0] ln_rd_data_o,

    input buf_idx_t                       ln_wr_buffer_i,
    input logic     [NumPorts-1:0]        ln_wr_en_i,
    input logic     [NumPorts-1:0][T-1:0] ln_wr_addr_i,
    input logic     [NumPorts-1:0][W-1:0] ln_wr_data_i
);

  localparam int unsigned BankAddrBits = T - 2;
  localparam int unsigned BankDepth = 2 ** BankAddrBits;
  localparam int unsigned NumAccess = 2 + NumPorts;  // store or load side first, then the lanes

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [BankAddrBits-1:0] bank_addr_t;

  if (T < 3 || T > MaxTileLog) begin : gen_tile_log_check
    $error("ksv_ntt_tile: TileLog must be 3 to MaxTileLog");
  end

  // ACCESS LISTS
  // Reads and writes each form one list, the memory side in entries 0 and 1 and the lanes
  // after them. Every entry names its buffer and the phase that buffer must be in.
  logic       [NumAccess-1:0]        rd_en;
  buf_idx_t   [NumAccess-1:0]        rd_buffer;
  logic       [NumAccess-1:0][T-1:0] rd_addr;
  logic       [NumAccess-1:0]        wr_en;
  buf_idx_t   [NumAccess-1:0]        wr_buffer;
  logic       [NumAccess-1:0][T-1:0] wr_addr;
  logic       [NumAccess-1:0][W-1:0] wr_data;
  buf_phase_e [NumAccess-1:0]        rd_phase;
  buf_phase_e [NumAccess-1:0]        wr_phase;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      rd_en[i]     = st_rd_en_i[i];
      rd_buffer[i] = st_rd_buffer_i;
      rd_addr[i]   = st_rd_addr_i[i];
      rd_phase[i]  = BufStore;
      wr_en[i]     = ld_wr_en_i[i];
      wr_buffer[i] = ld_wr_buffer_i;
      wr_addr[i]   = ld_wr_addr_i[i];
      wr_data[i]   = ld_wr_data_i[i];
      wr_phase[i]  = BufLoad;
    end
    for (int i = 0; i < NumPorts; i++) begin
      rd_en[2+i]     = ln_rd_en_i[i];
      rd_buffer[2+i] = ln_rd_buffer_i;
      rd_addr[2+i]   = ln_rd_addr_i[i];
      rd_phase[2+i]  = BufCompute;
      wr_en[2+i]     = ln_wr_en_i[i];
      wr_buffer[2+i] = ln_wr_buffer_i;
      wr_addr[2+i]   = ln_wr_addr_i[i];
      wr_data[2+i]   = ln_wr_data_i[i];
      wr_phase[2+i]  = BufCompute;
    end
  end

  // BANK MAP
  // An access goes to its buffer only while that buffer is in the access's phase, so a
  // misdirected access cannot corrupt a tile that another unit owns.
  bank_t      [NumAccess-1:0] rd_bank;
  bank_addr_t [NumAccess-1:0] rd_bank_addr;
  logic       [NumAccess-1:0] rd_live;
  bank_t      [NumAccess-1:0] wr_bank;
  bank_addr_t [NumAccess-1:0] wr_bank_addr;
  logic       [NumAccess-1:0] wr_live;

  always_comb begin
    for (int i = 0; i < NumAccess; i++) begin
      logic   [MaxTileLog-1:0] rd_full;
      logic   [MaxTileLog-1:0] wr_full;
      shape_t                  rd_cols;
      shape_t                  wr_cols;
      rd_cols         = buf_log_cols_i[rd_buffer[i]];
      wr_cols         = buf_log_cols_i[wr_buffer[i]];
      rd_full         = MaxTileLog'(rd_addr[i]);
      wr_full         = MaxTileLog'(wr_addr[i]);
      rd_bank[i]      = tile_bank(rd_full, rd_cols, T);
      wr_bank[i]      = tile_bank(wr_full, wr_cols, T);
      rd_bank_addr[i] = BankAddrBits'(tile_bank_addr(rd_full, rd_cols));
      wr_bank_addr[i] = BankAddrBits'(tile_bank_addr(wr_full, wr_cols));
      rd_live[i]      = rd_en[i] && (buf_phase_i[rd_buffer[i]] == rd_phase[i]);
      wr_live[i]      = wr_en[i] && (buf_phase_i[wr_buffer[i]] == wr_phase[i]);
    end
  end

  // BANKS
  logic [W-1:0] bank_rd_data[NumBuffers][NumBanks];
  logic [NumAccess-1:0] rd_hit[NumBuffers][NumBanks];
  logic [NumAccess-1:0] wr_hit[NumBuffers][NumBanks];

  for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer
    for (genvar k = 0; k < NumBanks; k++) begin : gen_bank
      logic               rd_sel;
      bank_addr_t         rd_sel_addr;
      logic               wr_sel;
      bank_addr_t         wr_sel_addr;
      logic       [W-1:0] wr_sel_data;

      always_comb begin
        rd_sel_addr = '0;
        wr_sel_addr = '0;
        wr_sel_data = '0;
        for (int i = 0; i < NumAccess; i++) begin
          rd_hit[b][k][i] = rd_en[i] && (rd_buffer[i] == BufBits'(b)) && (rd_bank[i] == BankBits'(k));
          wr_hit[b][k][i] = wr_en[i] && (wr_buffer[i] == BufBits'(b)) && (wr_bank[i] == BankBits'(k));
          if (rd_hit[b][k][i] && rd_live[i]) begin
            rd_sel_addr |= rd_bank_addr[i];
          end
          if (wr_hit[b][k][i] && wr_live[i]) begin
            wr_sel_addr |= wr_bank_addr[i];
            wr_sel_data |= wr_data[i];
          end
        end
      end

      assign rd_sel = |(rd_hit[b][k] & rd_live);
      assign wr_sel = |(wr_hit[b][k] & wr_live);

      ksv_ram_1r1w #(
          .Depth(BankDepth),
          .Width(W)
      ) u_bank (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_sel),
          .wr_addr_i(wr_sel_addr),
          .wr_data_i(wr_sel_data),
          .rd_en_i  (rd_sel),
          .rd_addr_i(rd_sel_addr),
          .rd_data_o(bank_rd_data[b][k])
      );
    end
  end

  // READ RETURN
  // The bank and buffer of each read are kept for the cycle in which the bank gives its data,
  // and the selected word is registered, so data leaves exactly TileReadLatency cycles after
  // its address.
  logic     [NumAccess-1:0]        ret_valid_q;
  buf_idx_t [NumAccess-1:0]        ret_buffer_q;
  bank_t    [NumAccess-1:0]        ret_bank_q;
  logic     [NumAccess-1:0][W-1:0] ret_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
    end else begin
      ret_valid_q <= rd_live;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumAccess; i++) begin
      if (rd_live[i]) begin
        ret_buffer_q[i] <= rd_buffer[i];
        ret_bank_q[i]   <= rd_bank[i];
      end
      if (ret_valid_q[i]) begin
        ret_data_q[i] <= bank_rd_data[ret_buffer_q[i]][ret_bank_q[i]];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      st_rd_data_o[i] = ret_data_q[i];
    end
    for (int i = 0; i < NumPorts; i++) begin
      ln_rd_data_o[i] = ret_data_q[2+i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar i = 0; i < NumAccess; i++) begin : gen_access_checks
    property p_read_phase;
      @(posedge clk_i) disable iff (!rst_ni) rd_en[i] |-> buf_phase_i[rd_buffer[i]] == rd_phase[i];
    endproperty
    assert property (p_read_phase)
    else $error("ksv_ntt_tile: read %0d to buffer %0d in the wrong phase", i, rd_buffer[i]);

    property p_write_phase;
      @(posedge clk_i) disable iff (!rst_ni) wr_en[i] |-> buf_phase_i[wr_buffer[i]] == wr_phase[i];
    endproperty
    assert property (p_write_phase)
    else $error("ksv_ntt_tile: write %0d to buffer %0d in the wrong phase", i, wr_buffer[i]);

    property p_read_buffer_range;
      @(posedge clk_i) disable iff (!rst_ni) rd_en[i] |-> 32'(rd_buffer[i]) < NumBuffers;
    endproperty
    assert property (p_read_buffer_range);

    property p_write_buffer_range;
      @(posedge clk_i) disable iff (!rst_ni) wr_en[i] |-> 32'(wr_buffer[i]) < NumBuffers;
    endproperty
    assert property (p_write_buffer_range);
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : gen_buffer_checks
    for (genvar k = 0; k < NumBanks; k++) begin : gen_bank_checks
      property p_one_read_per_bank;
        @(posedge clk_i) disable iff (!rst_ni) $onehot0(
            rd_hit[b][k]
        );
      endproperty
      assert property (p_one_read_per_bank)
      else $error("ksv_ntt_tile: reads %b meet on buffer %0d bank %0d", rd_hit[b][k], b, k);

      property p_one_write_per_bank;
        @(posedge clk_i) disable iff (!rst_ni) $onehot0(
            wr_hit[b][k]
        );
      endproperty
      assert property (p_one_write_per_bank)
      else $error("ksv_ntt_tile: writes %b meet on buffer %0d bank %0d", wr_hit[b][k], b, k);
    end

    // The bank map needs at least one row bit
    property p_shape;
      @(posedge clk_i) disable iff (!rst_ni)
        buf_phase_i[b] != BufFree |-> 32'(buf_log_cols_i[b]) <= T - 1;
    endproperty
    assert property (p_shape);
  end
`endif

endmodule
