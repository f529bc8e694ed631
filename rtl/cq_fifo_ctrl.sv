// FIFO pointers and level

module cq_fifo_ctrl #(
    parameter  int unsigned DEPTH            = 4,
    parameter  bit          CLEAR_KEEPS_HEAD = 1'b0,
    localparam int unsigned ADDR_W           = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W          = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic               pop,
    output logic               write_enable,
    output logic [ ADDR_W-1:0] write_addr,
    output logic [ ADDR_W-1:0] read_addr,
    output logic               not_empty,
    output logic               full,
    output logic [LEVEL_W-1:0] free,
    output logic [LEVEL_W-1:0] level
);

  logic [ ADDR_W-1:0] write_ptr_q;
  logic [ ADDR_W-1:0] read_ptr_q;
  logic [ ADDR_W-1:0] read_ptr_step;
  logic [LEVEL_W-1:0] level_q;
  logic               push_ok;
  logic               pop_ok;
  logic               keep_head;

  assign push_ok = push && !clear && (level_q != LEVEL_W'(DEPTH));
  assign pop_ok = pop && (level_q != '0);
  assign read_ptr_step = (read_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;

  // A clear may keep an entry that is being presented and not taken
  assign keep_head = CLEAR_KEEPS_HEAD && (level_q != '0) && !pop_ok;

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (pop_ok) begin
        read_ptr_q <= read_ptr_step;
      end
      if (clear) begin
        write_ptr_q <= (pop_ok || keep_head) ? read_ptr_step : read_ptr_q;
        level_q <= LEVEL_W'(keep_head);
      end else begin
        if (push_ok) begin
          write_ptr_q <= (write_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
        end
        if (push_ok != pop_ok) begin
          level_q <= push_ok ? level_q + 1'b1 : level_q - 1'b1;
        end
      end
    end
  end

  assign write_enable = push_ok;
  assign write_addr = write_ptr_q;
  assign read_addr = read_ptr_q;
  assign not_empty = (level_q != '0);
  assign full = (level_q == LEVEL_W'(DEPTH));
  assign free = LEVEL_W'(DEPTH) - level_q;
  assign level = level_q;

endmodule
