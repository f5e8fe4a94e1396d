// Coefficient banks: time taps in four RAMs (one per tap), frequency taps in
// twelve RAMs (one per tap), held twice so that both carriers of a pair read a
// whole vector in one cycle. Writes come from the control port one word at a
// time, and reads go to the bank that the burst has bound.
module ssn_chest_coef
  import ssn_pkg::*;
#(
    localparam int unsigned TIME_ADDR_W = $clog2(COEF_TIME_VECTORS),
    localparam int unsigned FREQ_ADDR_W = $clog2(COEF_FREQ_VECTORS),
    localparam int unsigned FREQ_RAM_W  = $clog2(BANKS * COEF_FREQ_VECTORS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      write_en_i,
    input  logic                      write_bank_i,
    input  logic    [COEF_ADDR_W-1:0] write_addr_i,
    input  logic    [           31:0] write_data_i,
    input  logic                      read_bank_i,
    input  logic                      time_re_i,
    input  logic    [TIME_ADDR_W-1:0] time_addr_i,
    output ssn_iq_t                   time_taps_o [COEF_TIME_TAPS],
    input  logic                      freq_re_i,
    input  logic    [FREQ_ADDR_W-1:0] freq_addr_i [             2],
    output ssn_iq_t                   freq_taps_o [             2][COEF_FREQ_TAPS]
);

  // Write decode: vector and tap of the word
  logic write_q;
  logic write_time_q;
  logic write_bank_q;
  logic [COEF_ADDR_W-1:0] write_addr_q;
  logic [31:0] write_data_q;
  logic [COEF_ADDR_W-1:0] freq_offset;
  logic [COEF_ADDR_W+10:0] freq_product;
  logic [FREQ_ADDR_W-1:0] freq_vector;
  logic [3:0] freq_tap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_en_i && (write_addr_i < COEF_ADDR_W'(COEF_WORDS));
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_en_i) begin
      write_time_q <= write_addr_i < COEF_ADDR_W'(COEF_FREQ_BASE);
      write_bank_q <= write_bank_i;
      write_addr_q <= write_addr_i;
      write_data_q <= write_data_i;
    end
  end

  // Offset div 12 as (offset * 1366) >> 14, exact below 864
  assign freq_offset = write_addr_q - COEF_ADDR_W'(COEF_FREQ_BASE);
  assign freq_product = (COEF_ADDR_W + 11)'(freq_offset) * (COEF_ADDR_W + 11)'(1366);
  assign freq_vector = FREQ_ADDR_W'(freq_product >> 14);
  assign freq_tap = 4'(freq_offset - COEF_ADDR_W'(freq_vector) * COEF_ADDR_W'(COEF_FREQ_TAPS));

  // Both banks share each RAM, bank in the top address bit (time) or at
  // offset 72 (frequency). A burst reads
  // only its bound bank and control never writes a bound bank, so a read and
  // a write never meet on one address.
  ssn_iq_t time_rdata[COEF_TIME_TAPS];
  ssn_iq_t freq_rdata[2][COEF_FREQ_TAPS];

  for (genvar j = 0; j < COEF_TIME_TAPS; j++) begin : g_time
    ssn_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(BANKS << TIME_ADDR_W)
    ) u_time (
        .clk_i  (clk_i),
        .re_i   (time_re_i),
        .raddr_i({read_bank_i, time_addr_i}),
        .rdata_o(time_rdata[j]),
        .we_i   (write_q && write_time_q && write_addr_q[1:0] == 2'(j)),
        .waddr_i({write_bank_q, TIME_ADDR_W'(write_addr_q >> 2)}),
        .wdata_i(write_data_q)
    );
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar i = 0; i < COEF_FREQ_TAPS; i++) begin : g_freq
      ssn_ram_1r1w #(
          .WIDTH(32),
          .DEPTH(BANKS * COEF_FREQ_VECTORS)
      ) u_freq (
          .clk_i(clk_i),
          .re_i(freq_re_i),
          .raddr_i(FREQ_RAM_W'(read_bank_i) * FREQ_RAM_W'(COEF_FREQ_VECTORS) + FREQ_RAM_W'(freq_addr_i[c])),
          .rdata_o(freq_rdata[c][i]),
          .we_i(write_q && !write_time_q && freq_tap == 4'(i)),
          .waddr_i(FREQ_RAM_W'(write_bank_q) * FREQ_RAM_W'(COEF_FREQ_VECTORS) + FREQ_RAM_W'(freq_vector)),
          .wdata_i(write_data_q)
      );
    end
  end

  assign time_taps_o = time_rdata;
  assign freq_taps_o = freq_rdata;

endmodule
