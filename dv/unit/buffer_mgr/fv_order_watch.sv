// Watches two consecutive frames of one class and flags the second leaving before the first.
module fv_order_watch
  import tul_pkg::*;
#(
    parameter int unsigned Classes = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 arm_i,        // watch the frame queued in this cycle
    input logic                 push_i,
    input class_t               push_class_i,
    input cell_t                push_cell_i,
    input logic   [Classes-1:0] pop_i,
    input cell_t                head_cell_i [Classes]
);

  `include "tul_assert.svh"

  typedef enum logic [1:0] {
    WatchIdle,
    WatchFirst,
    WatchBoth
  } watch_e;

  watch_e watch_q;
  class_t class_q;
  cell_t  first_q;
  cell_t  second_q;
  logic   first_gone_q;
  logic   popped;
  cell_t  popped_cell;
  logic   out_of_order;
  logic   watching_both;

  assign popped = pop_i[class_q];
  assign popped_cell = head_cell_i[class_q];
  assign watching_both = watch_q == WatchBoth;
  assign out_of_order = watching_both && popped && !first_gone_q && popped_cell == second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= WatchIdle;
      class_q      <= '0;
      first_q      <= '0;
      second_q     <= '0;
      first_gone_q <= 1'b0;
    end else begin
      if (watch_q != WatchIdle && popped && popped_cell == first_q) begin
        first_gone_q <= 1'b1;
      end

      // A pair is done when its second frame leaves, or when the first leaves before a second
      // is queued, and the watch is then armed again.
      case (watch_q)
        WatchIdle: begin
          if (arm_i && push_i) begin
            watch_q      <= WatchFirst;
            class_q      <= push_class_i;
            first_q      <= push_cell_i;
            first_gone_q <= 1'b0;
          end
        end
        WatchFirst: begin
          if (push_i && push_class_i == class_q) begin
            watch_q  <= WatchBoth;
            second_q <= push_cell_i;
          end else if (first_gone_q) begin
            watch_q <= WatchIdle;
          end
        end
        default: begin
          if (popped && popped_cell == second_q) begin
            watch_q <= WatchIdle;
          end
        end
      endcase
    end
  end

  // PROPERTY
  always_comb begin
    if (rst_ni) begin
      `TUL_PROVE(!out_of_order)
    end
  end

  `TUL_ASSERT_NEVER(ClassOrder, out_of_order, clk_i, rst_ni)

endmodule
