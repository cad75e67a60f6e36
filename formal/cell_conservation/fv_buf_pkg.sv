// Free choices of the buffer manager proofs, one field per decision of the traffic.
package fv_buf_pkg;
  import tul_pkg::*;

  typedef struct packed {
    logic                  open;
    logic [1:0]            open_cells;
    logic [6:0]            tail_bytes;
    logic                  request;
    logic                  commit;
    logic                  abort;
    logic [1:0]            reserve;
    logic [1:0]            reserve_high;
    logic [1:0]            start;
    logic [1:0]            cancel;
    logic [1:0]            ready;
    logic [1:0]            done;
    logic [1:0]            discard;
    logic                  drop;
    logic [ClassWidth-1:0] pick;
  } choice_t;
endpackage
