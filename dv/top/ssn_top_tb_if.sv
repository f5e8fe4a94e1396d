// Top-level pins seen by the testbench classes
interface ssn_top_tb_if (
    input logic clk
);
  import ssn_pkg::*;

  // Sized for the largest build, so that one virtual interface type serves
  // every NANT; the build's ports take the low bits
  localparam int unsigned NANT = 4;

  logic rst_n;

  // Antenna ports
  logic [NANT-1:0]       ant_tvalid;
  logic [NANT-1:0]       ant_tready;
  logic [NANT-1:0][31:0] ant_tdata;
  logic [NANT-1:0]       ant_tuser;

  // Control
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;

  // Payload
  logic                   m_tvalid;
  logic                   m_tready;
  logic [AXIS_DATA_W-1:0] m_tdata;
  logic [AXIS_KEEP_W-1:0] m_tkeep;
  logic                   m_tlast;
  ssn_axis_user_t         m_tuser;

  logic irq;

  // Clock edges since time zero, for the drivers' timing checks
  longint unsigned cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
