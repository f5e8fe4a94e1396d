// Symbol ring: four slots per antenna, each split into an even and an odd
// carrier bank, every slot and bank its own single-port RAM so that the
// equalizer reads one slot while a pipeline writes or reads back another. A
// pipeline's write wins over its read-back, which wins over the equalizer.
module ssn_fft_ring
  import ssn_pkg::*;
#(
    parameter int unsigned NANT = 2,
    localparam int unsigned P = (NANT + 1) / 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic    [          P-1:0]                  we_i,
    input  logic    [          P-1:0][      ANT_W-1:0] ant_i,
    input  logic    [          P-1:0][RING_SLOT_W-1:0] slot_i,
    input  logic    [          P-1:0]                  bank_i,
    input  logic    [          P-1:0][     PAIR_W-1:0] addr_i,
    input  ssn_iq_t [          P-1:0]                  data_i,
    input  logic    [          P-1:0]                  pipe_rd_en_i,
    input  logic    [          P-1:0][      ANT_W-1:0] pipe_rd_ant_i,
    input  logic    [          P-1:0][RING_SLOT_W-1:0] pipe_rd_slot_i,
    input  logic    [          P-1:0]                  pipe_rd_bank_i,
    input  logic    [          P-1:0][     PAIR_W-1:0] pipe_rd_addr_i,
    output ssn_iq_t [          P-1:0]                  pipe_rd_data_o,
    input  logic                                       rd_en_i,
    input  logic    [RING_SLOT_W-1:0]                  rd_slot_i,
    input  logic    [     PAIR_W-1:0]                  rd_pair_i,
    output ssn_iq_t [       NANT-1:0][            1:0] rd_data_o
);

  localparam int unsigned BANK_DEPTH = NUSED_MAX / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  logic rd_en_q;
  logic [RING_SLOT_W-1:0] rd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q   <= 1'b0;
      rd_slot_q <= '0;
    end else begin
      rd_en_q <= rd_en_i;
      if (rd_en_i) begin
        rd_slot_q <= rd_slot_i;
      end
    end
  end

  ssn_iq_t rdata[NANT][RING_SLOTS][2];

  for (genvar a = 0; a < NANT; a++) begin : g_ant
    localparam int unsigned PIPE = a / 2;

    for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
      for (genvar b = 0; b < 2; b++) begin : g_bank
        logic write;
        logic read;
        logic pipe_read;

        assign write = we_i[PIPE] && (ant_i[PIPE] == ANT_W'(a)) && (slot_i[PIPE] == RING_SLOT_W'(s))
            && (bank_i[PIPE] == 1'(b));
        assign pipe_read = pipe_rd_en_i[PIPE] && (pipe_rd_ant_i[PIPE] == ANT_W'(a)) &&
            (pipe_rd_slot_i[PIPE] == RING_SLOT_W'(s)) && (pipe_rd_bank_i[PIPE] == 1'(b));
        assign read = rd_en_i && (rd_slot_i == RING_SLOT_W'(s));

        ssn_ram_1p #(
            .WIDTH($bits(ssn_iq_t)),
            .DEPTH(BANK_DEPTH)
        ) u_ram (
            .clk_i(clk_i),
            .en_i(write || pipe_read || read),
            .we_i(write),
            .addr_i (write ? BANK_ADDR_W'(addr_i[PIPE])
                        : pipe_read ? BANK_ADDR_W'(pipe_rd_addr_i[PIPE]) : BANK_ADDR_W'(rd_pair_i)),
            .wdata_i(data_i[PIPE]),
            .rdata_o(rdata[a][s][b])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_q) begin
        rd_data_o[a][0] <= rdata[a][rd_slot_q][0];
        rd_data_o[a][1] <= rdata[a][rd_slot_q][1];
      end
    end
  end

  // Read-back data of each pipeline, one cycle after its request
  for (genvar p = 0; p < P; p++) begin : g_pipe
    localparam int unsigned ODD = (2 * p + 1 < NANT) ? 2 * p + 1 : 2 * p;
    logic odd_q;
    logic [RING_SLOT_W-1:0] slot_q;
    logic bank_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        odd_q  <= 1'b0;
        slot_q <= '0;
        bank_q <= 1'b0;
      end else if (pipe_rd_en_i[p]) begin
        odd_q  <= pipe_rd_ant_i[p][0];
        slot_q <= pipe_rd_slot_i[p];
        bank_q <= pipe_rd_bank_i[p];
      end
    end

    assign pipe_rd_data_o[p] = odd_q ? rdata[ODD][slot_q][bank_q] : rdata[2*p][slot_q][bank_q];
  end

endmodule
