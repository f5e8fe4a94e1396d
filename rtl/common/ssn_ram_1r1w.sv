// Two-port RAM wrapper: one read and one write per cycle, read data one
// cycle after a read and held until the next one. Up to FLOP_BITS_MAX bits it
// is a flop array; above that it is tiled from the fakeregfile macro shape
// with the smallest footprint in the layout. The write mask is tied to all
// ones.
module ssn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned SHAPES = 2;
  // Placement halo on each side of a macro, as MACRO_PLACE_HALO in pnr/config.mk
  localparam int unsigned HALO = 200;

  // Macro shapes on the platform, words and bits. The 128 x 64 shape is left
  // out, because all of its pins sit on one short edge and the router could
  // not reach them among the channel estimator's 72 copies.
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 32;
      1: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 46;
      1: return 64;
      default: return 1;
    endcase
  endfunction

  // Outline of each shape from its LEF, width and height in units of 10 nm
  function automatic int unsigned shape_x(int unsigned shape);
    case (shape)
      0: return 608;
      1: return 836;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned shape_y(int unsigned shape);
    case (shape)
      0: return 1680;
      1: return 2800;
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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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
    logic [MACRO_ADDR_W-1:0] read_local;
    logic [MACRO_ADDR_W-1:0] write_local;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;

    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata_i;
    end

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign read_local = raddr_i[MACRO_ADDR_W-1:0];
      assign write_local = waddr_i[MACRO_ADDR_W-1:0];
      assign read_row = ROW_W'(raddr_i[ADDR_W-1:MACRO_ADDR_W]);
      assign write_row = ROW_W'(waddr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      always_comb begin
        read_local = '0;
        write_local = '0;
        read_local[ADDR_W-1:0] = raddr_i;
        write_local[ADDR_W-1:0] = waddr_i;
      end
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(r);
      logic row_read;
      logic row_write;
      assign row_read  = re_i && (read_row == ROW_INDEX);
      assign row_write = we_i && (write_row == ROW_INDEX);
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          0: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_read),
                .raddr_in (read_local),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_write),
                .waddr_in (write_local),
                .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end
          1: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .wclk     (clk_i),
                .ren_in   (row_read),
                .raddr_in (read_local),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (row_write),
                .waddr_in (write_local),
                .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1)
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
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_direct
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end
  end

endmodule
