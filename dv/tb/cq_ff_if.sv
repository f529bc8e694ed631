// Feed-forward interface

interface cq_ff_if (
    input logic clk
);
  import cq_pkg::*;

  logic           valid;
  logic           ready;
  cq_ff_payload_t payload;
endinterface
