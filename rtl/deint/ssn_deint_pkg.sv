// Deinterleaver internal types
package ssn_deint_pkg;

  import ssn_pkg::*;

  localparam int unsigned ROWS = QM_MAX;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned CHUNK_W = 3;
  localparam int unsigned CWSLOT_W = 3;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned SIDE_ENTRIES = 2 * ROWS;
  localparam int unsigned SIDE_W = 4;
  localparam int unsigned NS_W = 14;
  localparam int unsigned QM_W = 4;
  localparam int unsigned FREE_W = 7;

  // Position in the circular buffer as (column, chunk of the column, lane of the chunk)
  typedef struct packed {
    logic [COL_W-1:0]   col;
    logic [CHUNK_W-1:0] chunk;
    logic [LANE_W-1:0]  lane;
  } ssn_deint_pos_t;

  // One QAM symbol as the rows see it
  typedef struct packed {
    logic                data;
    logic                last;
    logic                tag;
    logic                cwpar;
    logic [CWSLOT_W-1:0] slot;
  } ssn_deint_sym_t;

  // One chunk on its way to the pool
  typedef struct packed {
    logic                tag;
    logic [CWSLOT_W-1:0] slot;
    logic [COL_W-1:0]    col;
    logic [CHUNK_W-1:0]  chunk;
    logic [LANE_W-1:0]   lo;
    logic [LANE_W-1:0]   hi;
    logic                merge;
    logic [SIDE_W-1:0]   side;
    logic [STAMP_W-1:0]  stamp;
    logic                second;
  } ssn_deint_op_t;

endpackage
