// Slot-time bound tests

class cq_slot_tests extends cq_tests;
  localparam string WorstTable = "dv/tests/cases/slot_worst.apb";
  localparam string AcceptedTable = "dv/tests/cases/slot_accepted.apb";
  localparam string RefusedTable = "dv/tests/cases/slot_refused.apb";
  localparam string Memory3RefusedTable = "dv/tests/cases/slot_m3_refused.apb";
  localparam string ReviewLayersTable = "dv/tests/cases/slot_review_layers.apb";
  localparam string ReviewSharedTable = "dv/tests/cases/slot_review_shared.apb";

  // Slot-time bounds of the tables (Table swap, Slot-time bound)
  localparam int unsigned WorstBound = 336;
  localparam int unsigned AcceptedBound = 320;
  localparam int unsigned RefusedBound = 321;
  localparam int unsigned Memory3RefusedBound = 321;

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    case (cfg.test)
      "slot_worst": slot_refusal(WorstTable, WorstBound);
      "slot_refused": slot_refusal(RefusedTable, RefusedBound);
      "slot_m3_refused": slot_refusal(Memory3RefusedTable, Memory3RefusedBound);
      "slot_accepted": slot_accepted();
      "slot_review_layers": review_table(ReviewLayersTable);
      "slot_review_shared": review_table(ReviewSharedTable);
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  // Run the slowest accepted table and read the slot counter against its bound
  task slot_accepted();
    cq_code_table table_image;
    bit [31:0] value;
    cfg.defaults(AcceptedTable, 60, 0);
    gen.jitter = cfg.jitter;
    apply_reset(8);
    table_image = code(cfg.code_file);
    env.bring_up(table_image, 1);
    nominal_then_backlog(10, 30);

    env.read(16'(REG_COUNTER_BASE + 4 * 10), value);
    $display("[tb] slowest accepted table: largest slot time %0d cycles, bound %0d cycles", value,
             AcceptedBound);
    if (value > AcceptedBound) begin
      env.fail($sformatf("slot time %0d cycles exceeds the bound of %0d", value, AcceptedBound));
    end
  endtask

  // Run a table of the design review, falling back to the largest code if it is refused
  task review_table(string path);
    cq_code_table table_image;
    cfg.defaults(LargestCode, 40, 0);
    table_image = code(path);
    slot_review(table_image, 6, 12, 0, 0);
  endtask

  // Run the largest code, load a table over the bound, and check that the swap is refused and the
  // active table stays in use through the experiments that follow
  task slot_refusal(string path, int unsigned bound);
    cq_code_table table_image;
    bit accepted;
    bit [31:0] status;
    bit [31:0] errors;
    cfg.defaults(LargestCode, 24, 0);
    gen.jitter = cfg.jitter;
    apply_reset(8);
    env.bring_up(code(cfg.code_file), 1);
    random_experiments(cfg.rounds / 2, 6, 12);
    stream_rounds();

    // Request the swap, which the check must refuse
    table_image = code(path);
    $display("[tb] %0d: request a swap to %s, slot-time bound %0d cycles", env.cycle, path, bound);
    env.load_table(table_image);
    env.request_swap(0, accepted);
    env.read(REG_STATUS, status);
    env.read(REG_ERR_STATUS, errors);
    $display("[tb] %0d: after the check STATUS %h, ERR_STATUS %h", env.cycle, status, errors);
    if (status[0]) env.fail("STATUS.swap pending is set after a refused table");
    if (status[3]) env.fail("STATUS.table check busy is still set after the outcome");
    if (!errors[ERR_TABLE_REFUSED]) env.fail("ERR_STATUS.table refused is not set");
    if (!env.model.errors_seen[ERR_TABLE_REFUSED] || env.model.swap_pending) begin
      env.fail("the model does not refuse the table");
    end
    env.write(REG_ERR_STATUS, 32'hFFFF_FFFF);

    // Later experiments keep the active table, which the model checks bit for bit
    random_experiments(cfg.rounds - cfg.rounds / 2, 6, 12);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask
endclass
