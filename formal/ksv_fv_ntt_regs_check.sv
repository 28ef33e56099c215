// NTT register block checker: jobs start once and in push order, records pop once and in order, refusals and causes as specified.
module ksv_fv_ntt_regs_check
  import ksv_ntt_pkg::*;
#(
  parameter  int unsigned JobDepth     = 8,
  parameter  int unsigned NumContexts  = 4,
  parameter  bit          ProveJobs    = 1'b1,  // formal only, the job side
  parameter  bit          ProveRecords = 1'b1,  // formal only, records, status and causes
  localparam int unsigned CountBits    = $clog2(JobDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                   psel_i,
  input logic                   penable_i,
  input logic                   pwrite_i,
  input logic [ApbAddrBits-1:0] paddr_i,
  input logic [ApbDataBits-1:0] pwdata_i,
  input logic [            3:0] pstrb_i,
  input logic [ApbDataBits-1:0] prdata_i,
  input logic                   pslverr_i,

  input logic irq_i,

  input ksv_ntt_desc_t staged_i,      // descriptor a push in this cycle takes
  input ksv_ntt_ctx_t  staged_ctx_i,  // context that descriptor names, in this cycle

  input ksv_ntt_job_t job_i,
  input logic         job_valid_i,
  input logic         job_ready_i,

  input ksv_ntt_record_t record_i,
  input logic            record_valid_i
);

  localparam logic [9:0] WordCtrl      = 10'h002;
  localparam logic [9:0] WordStatus    = 10'h003;
  localparam logic [9:0] WordIrqStatus = 10'h004;
  localparam logic [9:0] WordIrqEnable = 10'h005;
  localparam logic [9:0] WordJobPush   = 10'h006;
  localparam logic [9:0] WordCmpPop    = 10'h007;
  localparam logic [9:0] WordCmpInfo   = 10'h100;
  localparam logic [9:0] WordCmpPos    = 10'h101;

  typedef struct packed {
    ksv_ntt_desc_t desc;
    ksv_ntt_ctx_t  ctx;
  } entry_t;

  // A job that names no existing context ends as a bad descriptor, so its
  // context is not compared.
  function automatic logic ctx_known(ksv_ntt_desc_t desc);
    return 32'(desc.context_idx) < NumContexts;
  endfunction

  // APB REQUESTS
  // Every request acts on the state of its setup cycle.
  logic       setup;
  logic       wr;
  logic       rd;
  logic       wr_any;
  logic [9:0] word;
  logic       push_req;
  logic       pop_req;
  logic       ctrl_wr;
  logic       flush;
  logic [1:0] irq_clear;

  assign setup     = psel_i && !penable_i;
  assign wr        = setup && pwrite_i;
  assign rd        = setup && !pwrite_i;
  assign wr_any    = wr && (pstrb_i != '0);
  assign word      = paddr_i[ApbAddrBits-1:2];
  assign push_req  = wr_any && (word == WordJobPush);
  assign pop_req   = wr_any && (word == WordCmpPop);
  assign ctrl_wr   = wr && (word == WordCtrl) && pstrb_i[0];
  assign flush     = ctrl_wr && pwdata_i[2];
  assign irq_clear = (wr && (word == WordIrqStatus) && pstrb_i[0]) ? pwdata_i[1:0] : '0;

  // SHADOW STATE
  // Jobs pushed and still in the queue, oldest first, the job that has left
  // and is not yet taken, and the records not yet popped, oldest first.
  entry_t                    queued_q   [JobDepth];
  logic      [CountBits-1:0] queued_count_q;
  entry_t                    flight_q;
  logic                      flight_valid_q;  // left the queue, not yet taken
  logic      [          1:0] flight_age_q;    // cycles since it left, up to 2
  logic                      started_q;       // taken, record not yet written
  ksv_ntt_record_t           records_q  [JobDepth];
  logic      [CountBits-1:0] record_count_q;
  logic                      enable_q;
  logic      [          1:0] irq_status_q;
  logic      [          1:0] irq_enable_q;
  logic                      irq_q;

  entry_t pushed;
  logic   busy;
  logic   push_ok;
  logic   pop_ok;
  logic   leave;
  logic   take;
  logic   error_record;

  always_comb begin
    pushed.desc = staged_i;
    pushed.ctx  = staged_ctx_i;
  end

  assign busy    = flight_valid_q || started_q;
  assign push_ok = push_req && (32'(queued_count_q) < JobDepth);
  assign pop_ok  = pop_req && (record_count_q != '0);
  assign leave   = enable_q && (queued_count_q != '0) && (32'(record_count_q) < JobDepth) && !busy;
  assign take    = job_valid_i && job_ready_i;

  assign error_record = record_valid_i && (record_i.status != NttStatusOk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_count_q <= '0;
      flight_valid_q <= 1'b0;
      flight_age_q   <= '0;
      started_q      <= 1'b0;
      record_count_q <= '0;
      enable_q       <= 1'b0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
    end else begin
      if (flush) begin
        queued_count_q <= '0;
      end else begin
        queued_count_q <= queued_count_q + CountBits'(push_ok) - CountBits'(leave);
      end
      if (leave) begin
        flight_valid_q <= 1'b1;
        flight_age_q   <= 2'd1;
      end else if (take) begin
        flight_valid_q <= 1'b0;
      end else if (flight_valid_q && flight_age_q != 2'd2) begin
        flight_age_q <= flight_age_q + 1'b1;
      end
      if (take) begin
        started_q <= 1'b1;
      end else if (record_valid_i) begin
        started_q <= 1'b0;
      end
      record_count_q <= record_count_q + CountBits'(record_valid_i) - CountBits'(pop_ok);
      if (ctrl_wr) begin
        enable_q <= pwdata_i[0];
      end
      if (wr && (word == WordIrqEnable) && pstrb_i[0]) begin
        irq_enable_q <= pwdata_i[1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | {error_record, record_valid_i};
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < JobDepth; i++) begin
      if (push_ok && i == int'(queued_count_q) - int'(leave)) begin
        queued_q[i] <= pushed;
      end else if (leave && i < JobDepth - 1) begin
        queued_q[i] <= queued_q[i+1];
      end
      if (record_valid_i && i == int'(record_count_q) - int'(pop_ok)) begin
        records_q[i] <= record_i;
      end else if (pop_ok && i < JobDepth - 1) begin
        records_q[i] <= records_q[i+1];
      end
    end
    if (leave) begin
      flight_q <= queued_q[0];
    end
  end

  // EXPECTED RESPONSES
  // PSLVERR of a push or pop and PRDATA of a status, record or cause read,
  // computed in the setup cycle for the access phase that follows.
  logic                   access_q;
  logic                   check_push_q;
  logic                   check_pop_q;
  logic                   check_status_q;
  logic                   check_record_q;
  logic                   check_irq_q;
  logic                   expect_err_q;
  logic [ApbDataBits-1:0] expect_data_q;
  logic [ApbDataBits-1:0] status_value;
  logic [ApbDataBits-1:0] record_value;
  logic                   record_read;

  always_comb begin
    status_value        = '0;
    status_value[0]     = busy;
    status_value[1]     = 32'(queued_count_q) == JobDepth;
    status_value[2]     = queued_count_q == '0;
    status_value[3]     = 32'(record_count_q) == JobDepth;
    status_value[4]     = record_count_q == '0;
    status_value[11:8]  = 4'(queued_count_q);
    status_value[19:16] = 4'(record_count_q);

    record_value = '0;
    if (record_count_q != '0) begin
      if (word == WordCmpInfo) begin
        record_value[15:0]  = records_q[0].job_id;
        record_value[19:16] = records_q[0].status;
        record_value[21:20] = records_q[0].resp;
        record_value[24]    = 1'b1;
      end else begin
        record_value[15:0]  = records_q[0].vector;
        record_value[17:16] = records_q[0].pass;
      end
    end
  end

  assign record_read = rd && (word == WordCmpInfo || word == WordCmpPos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q       <= 1'b0;
      check_push_q   <= 1'b0;
      check_pop_q    <= 1'b0;
      check_status_q <= 1'b0;
      check_record_q <= 1'b0;
      check_irq_q    <= 1'b0;
      expect_err_q   <= 1'b0;
      expect_data_q  <= '0;
    end else begin
      access_q       <= setup;
      check_push_q   <= push_req;
      check_pop_q    <= pop_req;
      check_status_q <= rd && (word == WordStatus);
      check_record_q <= record_read;
      check_irq_q    <= rd && (word == WordIrqStatus);
      expect_err_q   <= (push_req && !push_ok) || (pop_req && !pop_ok);
      if (word == WordStatus) begin
        expect_data_q <= status_value;
      end else if (word == WordIrqStatus) begin
        expect_data_q <= ApbDataBits'(irq_status_q);
      end else begin
        expect_data_q <= record_value;
      end
    end
  end

  // CHECKS
  logic offer_ok;
  logic fields_ok;
  logic push_resp_ok;
  logic pop_resp_ok;
  logic status_ok;
  logic record_ok;
  logic irq_read_ok;
  logic irq_ok;
  logic kept_ok;

  assign offer_ok    = job_valid_i == (flight_valid_q && flight_age_q == 2'd2);
  assign fields_ok   = !job_valid_i || (job_i.desc == flight_q.desc &&
                                        (!ctx_known(flight_q.desc) || job_i.ctx == flight_q.ctx));
  assign push_resp_ok = !(access_q && check_push_q) || (pslverr_i == expect_err_q);
  assign pop_resp_ok  = !(access_q && check_pop_q) || (pslverr_i == expect_err_q);
  assign status_ok   = !(access_q && check_status_q) || (prdata_i == expect_data_q);
  assign record_ok   = !(access_q && check_record_q) || (prdata_i == expect_data_q);
  assign irq_read_ok = !(access_q && check_irq_q) || (prdata_i == expect_data_q);
  assign irq_ok      = irq_i == irq_q;
  assign kept_ok     = !record_valid_i || (32'(record_count_q) < JobDepth);

  // Each check is written twice: as an immediate assertion for the Yosys
  // front end, and as a concurrent property for Verilator. The formal runs
  // split the immediate ones into two groups to keep each proof short.
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni && ProveJobs) begin
      // the oldest job that left is offered two cycles after it left, until taken
      assert (offer_ok);
      // with the descriptor it was pushed with and the context it named then
      assert (fields_ok);
      // a push to a full queue is refused, any other push is not
      assert (push_resp_ok);
    end
    if (rst_ni && ProveRecords) begin
      // a pop of an empty completion queue is refused, any other pop is not
      assert (pop_resp_ok);
      // counts, head record and causes as read over APB
      assert (status_ok);
      assert (record_ok);
      assert (irq_read_ok);
      assert (irq_ok);
      // a record always finds room
      assert (kept_ok);
    end
  end
`else
  property p_job_offer;
    @(posedge clk_i) disable iff (!rst_ni) offer_ok;
  endproperty
  assert property (p_job_offer);

  property p_job_fields;
    @(posedge clk_i) disable iff (!rst_ni) fields_ok;
  endproperty
  assert property (p_job_fields);

  property p_push_refused;
    @(posedge clk_i) disable iff (!rst_ni) push_resp_ok;
  endproperty
  assert property (p_push_refused);

  property p_pop_refused;
    @(posedge clk_i) disable iff (!rst_ni) pop_resp_ok;
  endproperty
  assert property (p_pop_refused);

  property p_status_counts;
    @(posedge clk_i) disable iff (!rst_ni) status_ok;
  endproperty
  assert property (p_status_counts);

  property p_record_head;
    @(posedge clk_i) disable iff (!rst_ni) record_ok;
  endproperty
  assert property (p_record_head);

  property p_irq_causes;
    @(posedge clk_i) disable iff (!rst_ni) irq_read_ok;
  endproperty
  assert property (p_irq_causes);

  property p_irq_line;
    @(posedge clk_i) disable iff (!rst_ni) irq_ok;
  endproperty
  assert property (p_irq_line);

  property p_record_kept;
    @(posedge clk_i) disable iff (!rst_ni) kept_ok;
  endproperty
  assert property (p_record_kept);

  // The sequencer's side: a record only for a job that was taken
  property p_record_of_taken;
    @(posedge clk_i) disable iff (!rst_ni) record_valid_i |-> started_q;
  endproperty
  assert property (p_record_of_taken);
`endif

endmodule
