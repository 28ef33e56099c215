// APB4 host for unit testbenches, usable by the generated register sweep.
package tb_apb_host_pkg;
  import ksv_reg_defs_pkg::*;

  class tb_apb_host extends ksv_apb_access;
    virtual tb_apb_if vif;
    int unsigned      protocol_errors;

    function new(virtual tb_apb_if vif);
      this.vif             = vif;
      this.protocol_errors = 0;
    endfunction

    // Inputs change on the falling edge. Responses are sampled one time unit
    // before the rising edge that ends the access phase.
    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output logic err);
      @(negedge vif.clk_i);
      vif.req.psel    = 1'b1;
      vif.req.penable = 1'b0;
      vif.req.paddr   = addr;
      vif.req.pwrite  = write;
      vif.req.pwdata  = wdata;
      vif.req.pstrb   = write ? strb : 4'h0;
      vif.req.pprot   = 3'($urandom_range(0, 7));
      @(negedge vif.clk_i);
      vif.req.penable = 1'b1;
      #4;
      if (vif.rsp.pready !== 1'b1) begin
        protocol_errors++;
        $display("APB: PREADY low in the access phase at 'h%03h", addr);
      end
      rdata = vif.rsp.prdata;
      err   = vif.rsp.pslverr;
      @(negedge vif.clk_i);
      vif.req.psel    = 1'b0;
      vif.req.penable = 1'b0;
      vif.req.pwrite  = 1'b0;
      vif.req.paddr   = 12'($urandom);
      vif.req.pwdata  = $urandom;
    endtask

    virtual task read(input logic [11:0] addr, output logic [31:0] data, output logic err);
      transfer(1'b0, addr, 32'h0, 4'h0, data, err);
    endtask

    virtual task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
      logic [31:0] unused_data;
      transfer(1'b1, addr, data, strb, unused_data, err);
    endtask
  endclass

endpackage
