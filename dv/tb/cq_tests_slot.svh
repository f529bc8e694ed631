// Worst-case slot time tests

class cq_slot_tests extends cq_tests;
  localparam string WorstTable = "dv/tests/cases/slot_worst.apb";

  // Bound on the slot time of the worst-case table from the per-layer waits of Window processor,
  // Worst-case slot time, counting three cycles for every layer that shares a word with the layer
  // two before it
  localparam int unsigned DerivedWorstSlot = 363;

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    case (cfg.test)
      "slot_worst": slot_worst();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  // Run the worst table found and read the slot counter against its derived bound
  task slot_worst();
    cq_code_table table_image;
    bit [31:0] value;
    cfg.defaults(WorstTable, 60, 0);
    gen.jitter = cfg.jitter;
    apply_reset(8);
    table_image = code(cfg.code_file);
    env.bring_up(table_image, 1);

    // Compare the slot time with the derived figure here, because it is over the 320-cycle budget
    // that the environment checks, and so are the latency figures that rest on that budget
    env.enforce_slot = 0;
    env.enforce_latency = 0;

    // Nominal rate first, then a backlog so that a round waits at every barrier
    random_experiments(cfg.rounds / 2, 10, 30);
    stream_rounds();
    gen.asap = 1;
    env.enforce_acceptance = 0;
    random_experiments(cfg.rounds - cfg.rounds / 2, 10, 30);
    stream_rounds();
    env.drain();
    env.finish_checks();

    env.read(16'(REG_COUNTER_BASE + 4 * 10), value);
    $display("[tb] worst-case table: largest slot time %0d cycles, derived bound %0d cycles", value,
             DerivedWorstSlot);
    if (value > DerivedWorstSlot) begin
      env.fail($sformatf("slot time %0d cycles exceeds the derived bound of %0d", value, DerivedWorstSlot));
    end else if (value < DerivedWorstSlot) begin
      $display("[tb] slot time %0d cycles, below the derived bound", value);
    end
  endtask
endclass
