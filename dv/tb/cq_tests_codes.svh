// Code swap and soft round tests

class cq_code_tests extends cq_tests;
  string paths[$];
  cq_code_table tables[$];

  function new(cq_env env);
    super.new(env);
  endfunction

  task run_case();
    case (cfg.test)
      "code_swaps": code_swaps();
      "mixed_soft": mixed_soft();
      default: env.fail($sformatf("unknown test %s", cfg.test));
    endcase
  endtask

  // Run experiments on each code in turn, the last one of each running back to back into a
  // swap to the next code, and go round the list twice
  task code_swaps();
    string list = "";
    int unsigned passes = 2;
    int unsigned swaps;
    bit accepted;
    void'($value$plusargs("codes=%s", list));
    void'($value$plusargs("passes=%d", passes));
    split_list(list, paths);
    if (paths.size() < 2) begin
      env.fail("code_swaps needs +codes= with two or more code files");
      return;
    end
    cfg.defaults(paths[0], 0, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    gen.asap = cfg.asap;
    foreach (paths[i]) tables.push_back(code(paths[i]));

    // Swaps wait for the window to empty, and a backlog queues rounds at the input
    env.enforce_latency = 0;
    if (cfg.asap) env.enforce_acceptance = 0;

    apply_reset(8);
    env.bring_up(tables[0], 1);
    swaps = passes * paths.size();
    for (int unsigned swap = 0; swap < swaps; swap++) begin
      int unsigned next = (swap + 1) % paths.size();
      $display("[tb] %0d: experiments on %s, then back to back into a swap to %s", env.cycle,
               paths[swap % paths.size()], paths[next]);
      gen.experiment_rounds($urandom_range(6, 1));
      gen.open_rounds($urandom_range(5, 1));
      stream_rounds();

      // Load the next code while the experiment runs, end it and request the swap
      env.load_table(tables[next]);
      void'(gen.next(0, 1));
      stream_rounds();
      env.request_swap(1, accepted);
    end
    gen.experiment_rounds($urandom_range(6, 1));
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask

  // Turn a round into a soft-flagged one of the given length, with random bin beats
  function void make_soft(cq_round r, int unsigned beat_count);
    r.beat_count = beat_count;
    r.build();
    r.beats[0][18] = 1'b1;
  endfunction

  // Write a random soft prior table into the shadow bank
  task load_soft_priors();
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int bin = 0; bin < SOFT_BINS; bin++) begin
        env.write(16'(REG_SOFT_BASE + 4 * (side * SOFT_BINS + bin)), 32'($urandom));
      end
    end
  endtask

  // Hard and soft rounds mixed within experiments, with soft-flagged rounds of the wrong length
  task mixed_soft();
    bit accepted;
    int unsigned soft_count = 0;
    int unsigned soft_short = 0;
    int unsigned soft_long = 0;
    cfg.defaults(LargestCode, 120, 20);
    env.ff.stall_percent = cfg.ff_stall_percent;
    gen.jitter = cfg.jitter;
    apply_reset(8);
    env.setup_ring();
    env.load_table(code(cfg.code_file));
    load_soft_priors();
    env.request_swap(1, accepted);
    env.set_ctrl(1, 1);

    // Flag about half of the rounds soft, keeping each round's outcome at the ingest
    random_experiments(cfg.rounds, 3, 12, cfg.error_percent);
    foreach (gen.out[i]) begin
      cq_round r = gen.out[i];
      if ($urandom_range(1)) continue;
      case (r.kind)
        ROUND_SHORT: begin
          if (BEATS_PER_SOFT_ROUND > BEATS_PER_ROUND + 1) begin
            make_soft(r, $urandom_range(BEATS_PER_SOFT_ROUND - 1, BEATS_PER_ROUND + 1));
            soft_short++;
          end
        end
        ROUND_LONG: begin
          make_soft(r, $urandom_range(BEATS_PER_SOFT_ROUND + 4, BEATS_PER_SOFT_ROUND + 1));
          soft_long++;
        end
        default: begin
          if (r.beat_count == BEATS_PER_ROUND) begin
            make_soft(r, BEATS_PER_SOFT_ROUND);
            soft_count++;
          end
        end
      endcase
    end
    $display("[tb] %0d: %0d rounds, %0d of them soft, %0d soft-flagged short and %0d long", env.cycle,
             gen.out.size(), soft_count, soft_short, soft_long);
    stream_rounds();

    // Swap to a new soft prior table between experiments
    env.load_table(code(cfg.code_file));
    load_soft_priors();
    env.request_swap(1, accepted);
    gen.experiment_rounds(12);
    foreach (gen.out[i]) make_soft(gen.out[i], BEATS_PER_SOFT_ROUND);
    stream_rounds();
    env.drain();
    env.finish_checks();
  endtask
endclass
