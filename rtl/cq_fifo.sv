// First-word fall-through FIFO

module cq_fifo #(
    parameter  int unsigned WIDTH            = 8,
    parameter  int unsigned DEPTH            = 4,
    parameter  bit          CLEAR_KEEPS_HEAD = 1'b0,
    localparam int unsigned ADDR_W           = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W          = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic               not_empty,
    output logic               full,
    output logic [LEVEL_W-1:0] free,
    output logic [LEVEL_W-1:0] level
);

  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;

  // Pointers and level
  cq_fifo_ctrl #(
      .DEPTH           (DEPTH),
      .CLEAR_KEEPS_HEAD(CLEAR_KEEPS_HEAD)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .push        (push),
      .pop         (pop),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .read_addr   (read_addr),
      .not_empty   (not_empty),
      .full        (full),
      .free        (free),
      .level       (level)
  );

  // Storage
  cq_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (write_enable),
      .waddr(write_addr),
      .wdata(push_data),
      .raddr(read_addr),
      .rdata(head)
  );

endmodule
