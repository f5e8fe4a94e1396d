// Signals of the control unit as the testbench drives and watches them
interface tb_ssn_ctl_if
  import ssn_pkg::*;
(
    input logic clk
);
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  ssn_time_t time_now;
  logic sample;
  logic overrun;
  logic [SEQ_W-1:0] overrun_seq;
  logic skew;
  logic slot_fault;

  logic sync_valid;
  logic sync_ready;
  ssn_burst_t sync_burst;
  logic bind_valid;
  logic [SET_W-1:0] bind_set;
  logic bind_ok;
  logic bind_bank;
  logic sched_valid;
  logic [SEQ_W-1:0] sched_seq;
  logic [TIME_W-1:0] sched_last;

  logic release_valid;
  logic release_bank;
  logic coef_we;
  logic coef_bank;
  logic [COEF_ADDR_W-1:0] coef_addr;
  logic [31:0] coef_data;
  logic [BANKS-1:0][1:0] lookahead;

  logic trailer_valid;
  ssn_burst_t trailer;
  logic [SEQ_N-1:0] kill;
  logic [SEQ_N-1:0] drop;
  ssn_cfg_t cfg;
endinterface
