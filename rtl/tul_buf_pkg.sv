// Types shared by the buffer manager and its submodules.
package tul_buf_pkg;

  import tul_pkg::*;

  // FRAME GEOMETRY
  localparam int unsigned FrameCellsWidth = 5;  // 1 to 16 cells
  localparam int unsigned FrameRowsWidth = 7;  // 1 to 64 rows

  typedef logic [FrameCellsWidth-1:0] frame_cells_t;
  typedef logic [FrameRowsWidth-1:0] frame_rows_t;
  typedef logic [RowInCellWidth-1:0] row_in_cell_t;
  typedef logic [WordInRowWidth-1:0] word_in_row_t;

  // A chain of cells handed back to the free pool
  typedef struct packed {
    logic         valid;
    cell_t        first;
    cell_t        last;
    frame_cells_t count;
  } chain_t;

  function automatic frame_cells_t frame_cells(input len_t length);
    return frame_cells_t'((length + len_t'(CellBytes - 1)) >> $clog2(CellBytes));
  endfunction

  function automatic chain_t head_chain(input logic valid, input cell_t first, input cell_t last,
                                        input len_t length);
    head_chain.valid = valid;
    head_chain.first = first;
    head_chain.last  = last;
    head_chain.count = frame_cells(length);
  endfunction

  typedef struct packed {
    logic  valid;
    cell_t cell_id;
  } link_req_t;

  typedef struct packed {
    logic                    valid;
    logic [RowAddrWidth-1:0] addr;
  } row_req_t;

  // Urgency of a channel's row read, lowest first
  typedef enum logic [1:0] {
    NeedPrefetch = 2'd0,  // later row of a reserved frame
    NeedFirst    = 2'd1,  // first row of a reserved frame
    NeedRefill   = 2'd2   // row of a started frame
  } read_need_e;

  // Frame handed from the enqueue side to its class queue
  typedef struct packed {
    logic   valid;
    class_t tclass;
    cell_t  cell_id;
    cell_t  last_cell;
    len_t   length;
  } queue_push_t;

endpackage
