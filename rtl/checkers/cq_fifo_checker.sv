// FIFO checker

module cq_fifo_checker #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               not_empty,
    input logic               full,
    input logic [LEVEL_W-1:0] level
);

  // Refuse overflow and underflow
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop))
  else $error("fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> not_empty)
  else $error("fifo: pop while empty");

  // Check the level bookkeeping
  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("fifo: level above depth");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push && !full && !(pop && not_empty)) |=> (level == $past(
      level
  ) + 1'b1))
  else $error("fifo: push not counted");

endmodule
