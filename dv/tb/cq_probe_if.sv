// Internal observation points

interface cq_probe_if (
    input logic clk
);
  import cq_pkg::*;

  logic       rst_n;
  logic       irq;
  logic       commit_valid;
  logic       commit_ready;
  cq_commit_t commit_data;
  logic       record_valid;
  logic       record_ready;
  cq_record_t record_data;
  logic       store_shift_valid;
endinterface
