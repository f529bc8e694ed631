// Flop array size check

module cq_ram_size_check
  import cq_pkg::FLOP_ARRAY_BITS;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) ();

  // Refuse an array past the flop limit, because it would need a macro with a registered read
  if (WIDTH * DEPTH > FLOP_ARRAY_BITS) begin : g_too_large
    $error("a %0d x %0d flop array exceeds the limit of %0d bits", DEPTH, WIDTH, FLOP_ARRAY_BITS);
  end

endmodule
