// Single-port RAM wrapper: one read or one write per cycle, read data one
// cycle after a read and held until the next one. Up to FLOP_BITS_MAX bits it
// is a flop array; above that it is tiled in width and depth from the fakeram
// macro shape with the smallest footprint in the layout, with a registered row
// select.
module ssn_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned SHAPES = 15;
  // Placement halo on each side of a macro, as MACRO_PLACE_HALO in pnr/config.mk
  localparam int unsigned HALO = 200;

  // Macro shapes on the platform, words and bits
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 128;
      1: return 2048;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 64;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      14: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 39;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 21;
      6: return 25;
      7: return 256;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  // Outline of each shape from its LEF, width and height in units of 10 nm
  function automatic int unsigned shape_x(int unsigned shape);
    case (shape)
      0: return 1672;
      1: return 2033;
      2: return 3325;
      3: return 836;
      4: return 893;
      5: return 551;
      6: return 1311;
      7: return 3325;
      8: return 1463;
      9: return 1672;
      10: return 1672;
      11: return 608;
      12: return 418;
      13: return 532;
      14: return 589;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned shape_y(int unsigned shape);
    case (shape)
      0: return 2160;
      1: return 16660;
      2: return 8400;
      3: return 4200;
      4: return 4200;
      5: return 1120;
      6: return 600;
      7: return 4680;
      8: return 600;
      9: return 8400;
      10: return 4200;
      11: return 1120;
      12: return 4200;
      13: return 1120;
      14: return 1120;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macros(int unsigned shape);
    int unsigned cols;
    int unsigned rows;
    cols = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
    rows = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
    return cols * rows;
  endfunction

  // The halo is counted because layout keeps it clear around every macro, so
  // many small macros take far more room than their outlines add up to
  function automatic longint unsigned footprint(int unsigned shape);
    longint unsigned x;
    longint unsigned y;
    x = 64'(shape_x(shape) + 2 * HALO);
    y = 64'(shape_y(shape) + 2 * HALO);
    return 64'(macros(shape)) * x * y;
  endfunction

  function automatic int unsigned wasted(int unsigned shape);
    return macros(shape) * shape_depth(shape) * shape_width(shape) - WIDTH * DEPTH;
  endfunction

  // Smallest footprint, then fewest wasted bits, then fewest macros
  function automatic int unsigned pick_shape();
    int unsigned best;
    logic better;
    best = 0;
    for (int unsigned s = 1; s < SHAPES; s++) begin
      if (footprint(s) != footprint(best)) begin
        better = footprint(s) < footprint(best);
      end else if (wasted(s) != wasted(best)) begin
        better = wasted(s) < wasted(best);
      end else begin
        better = macros(s) < macros(best);
      end
      if (better) begin
        best = s;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end else begin : g_macros
    localparam int unsigned SHAPE = pick_shape();
    localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] row_rdata[1<<ROW_W];

    // Rows past the last read as zero, so the select never leaves the array
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_spare
      assign row_rdata[r] = '0;
    end
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACRO_ADDR_W-1:0] local_addr;
    logic [ROW_W-1:0] row;

    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata_i;
    end

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign local_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(addr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      always_comb begin
        local_addr = '0;
        local_addr[ADDR_W-1:0] = addr_i;
      end
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(r);
      logic row_enable;
      assign row_enable = en_i && (row == ROW_INDEX);
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          0: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          8: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          9: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          10: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          11: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          12: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          13: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          14: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_none
          end
        endcase
      end
    end

    // Row of the last read. A single row takes no select, because its row
    // register would never be reset and synthesis keeps it as a live signal.
    if (ROWS > 1) begin : g_select
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          row_q <= row;
        end
      end

      assign rdata_o = row_rdata[row_q][WIDTH-1:0];
    end else begin : g_direct
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
