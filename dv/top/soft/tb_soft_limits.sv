// Posts around the soft buffer's limits at the ports of ssn_top, from posts.txt
module tb_soft_limits
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned LANES = 384,
    parameter int unsigned DESC_DEPTH = 16,
    parameter int unsigned SOFT_ENTRIES = 8
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WATCHDOG = 200000;

  // Register map of the Interface specification
  localparam logic [12:0] ADDR_ID = 13'h000;
  localparam logic [12:0] ADDR_BUILD = 13'h004;
  localparam logic [12:0] ADDR_DESC0 = 13'h030;
  localparam logic [12:0] ADDR_DESC_POST = 13'h040;
  localparam logic [12:0] ADDR_QUEUE = 13'h044;
  localparam logic [12:0] ADDR_ERROR = 13'h098;
  localparam logic [12:0] ADDR_CNT_REFUSED = 13'h0A0;

  logic clk = 1'b0;
  always #0.8695 clk = ~clk;

  logic rst_n;
  logic awvalid = 1'b0, awready;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic wvalid = 1'b0, wready;
  logic [31:0] wdata = '0;
  logic bvalid, bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0, arready;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic rvalid, rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic [NANT-1:0] ant_tready;
  logic m_tvalid, m_tlast, irq;
  logic [AXIS_DATA_W-1:0] m_tdata;
  logic [AXIS_KEEP_W-1:0] m_tkeep;
  ssn_axis_user_t m_tuser;

  ssn_top #(
      .NANT        (NANT),
      .LLR_W       (LLR_W),
      .LANES       (LANES),
      .DESC_DEPTH  (DESC_DEPTH),
      .SOFT_ENTRIES(SOFT_ENTRIES)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axis_ant_tvalid_i('0),
      .s_axis_ant_tready_o(ant_tready),
      .s_axis_ant_tdata_i ('0),
      .s_axis_ant_tuser_i ('0),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awprot_i    (3'b000),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (4'hF),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (bready),
      .s_axil_bresp_o     (bresp),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_araddr_i    (araddr),
      .s_axil_arprot_i    (3'b000),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (rready),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .m_axis_tvalid_o    (m_tvalid),
      .m_axis_tready_i    (1'b1),
      .m_axis_tdata_o     (m_tdata),
      .m_axis_tkeep_o     (m_tkeep),
      .m_axis_tlast_o     (m_tlast),
      .m_axis_tuser_o     (m_tuser),
      .irq_o              (irq)
  );

  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s", what);
    end
  endfunction

  // Requests change on the falling edge and are taken on the rising edge
  // that follows the cycle in which ready is seen high
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    @(negedge clk);
    awaddr = addr;
    wdata = data;
    awvalid = 1'b1;
    wvalid = 1'b1;
    do @(negedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    araddr = addr;
    arvalid = 1'b1;
    do @(negedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    check(rresp == RESP_OKAY, $sformatf("read of 0x%03h answered %0d", addr, rresp));
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    check(resp == RESP_OKAY, $sformatf("write of 0x%08h to 0x%03h answered %0d", data, addr, resp));
  endtask

  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] value;
    read(addr, value);
    check((value & mask) == (expected & mask),
          $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, value,
                    expected, mask));
  endtask

  task automatic reset_block();
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  string data_dir = ".";
  logic [31:0] build_expected;
  int fd;
  string line;
  string key;
  logic [31:0] words[4];
  int legal;
  int accepted = 0;
  int refused = 0;
  int posts = 0;
  int resets = 0;

  // Counts and the last sequence number restart at every reset
  task automatic after_reset(string what);
    read_check(ADDR_ID, 32'h5353_4E01, '1, what);
    read_check(ADDR_BUILD, build_expected, '1, what);
    read_check(ADDR_QUEUE, '0, '1, what);
    read_check(ADDR_CNT_REFUSED, '0, '1, what);
    read_check(ADDR_ERROR, '0, '1, what);
  endtask

  initial begin
    logic [1:0] resp;
    void'($value$plusargs("data=%s", data_dir));
    fd = $fopen({data_dir, "/build.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%h", build_expected) != 1) $fatal(1, "no build.txt in %s", data_dir);
    $fclose(fd);
    fd = $fopen({data_dir, "/posts.txt"}, "r");
    if (fd == 0) $fatal(1, "no posts.txt in %s", data_dir);

    // A falling edge before the first clock edge resets every flop at once
    rst_n = 1'b1;
    #0.1;
    reset_block();
    $display("FIRST RESET RELEASED");
    after_reset("after the first reset");

    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "reset") begin
        reset_block();
        resets++;
        accepted = 0;
        refused = 0;
        after_reset($sformatf("after reset %0d", resets));
        continue;
      end
      if (key != "post" ||
          $sscanf(line, "%s %h %h %h %h %d", key, words[0], words[1], words[2], words[3], legal) != 6)
        $fatal(1, "unparsed line in posts.txt: %s", line);
      posts++;
      for (int i = 0; i < 4; i++) write_ok(ADDR_DESC0 + AXIL_ADDR_W'(4 * i), words[i]);
      write(ADDR_DESC_POST, 32'h0, resp);
      check(resp == (legal != 0 ? RESP_OKAY : RESP_SLVERR),
            $sformatf("post answered %0d: %s", resp, line.substr(0, line.len() - 2)));
      if (legal != 0) accepted++;
      else refused++;
      read_check(ADDR_ERROR, legal != 0 ? 32'h0 : 32'h1, '1, $sformatf("after post %0d", posts));
      if (legal == 0) begin
        write_ok(ADDR_ERROR, 32'h1);
        read_check(ADDR_ERROR, '0, '1, "after ERROR.FIELD was cleared");
      end
      read_check(ADDR_CNT_REFUSED, 32'(refused), '1, $sformatf("after post %0d", posts));
      // Outstanding, completions waiting and LAST_SEQ. The head may have been taken, so
      // the queued count is left out.
      read_check(ADDR_QUEUE, (32'(accepted) << 8) | (32'(accepted == 0 ? 0 : accepted - 1) << 24),
                 32'hFF3F_3F00, $sformatf("after post %0d", posts));
    end
    $fclose(fd);

    check(posts > 0, "posts.txt holds no post");
    $display("%0d posts, %0d resets between them", posts, resets);
    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
