// FIFO checker

module cq_fifo_checker #(
    parameter  int unsigned DEPTH            = 4,
    parameter  bit          CLEAR_KEEPS_HEAD = 1'b0,
    localparam int unsigned LEVEL_W          = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input logic               pop,
    input logic               not_empty,
    input logic               full,
    input logic [LEVEL_W-1:0] free,
    input logic [LEVEL_W-1:0] level
);

  // Refuse overflow and underflow
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |-> (!full || pop))
  else $error("fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> not_empty)
  else $error("fifo: pop while empty");

  // Check the level bookkeeping
  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("fifo: level above depth");

  a_free_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) free == LEVEL_W'(DEPTH) - level)
  else $error("fifo: free count differs from the level");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !clear && !full && !(pop && not_empty)) |=> (level == $past(
      level
  ) + 1'b1))
  else $error("fifo: push not counted");

  // Empty on a clear, apart from a head that is kept
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> (level == LEVEL_W'(CLEAR_KEEPS_HEAD && $past(
      not_empty && !pop
  ))))
  else $error("fifo: entries left after a clear");

endmodule
