// Syndrome stream driver

class cq_axis_driver;
  virtual cq_axis_if vif;
  cq_env env;
  cq_round pending[$];
  bit busy = 0;
  bit direct = 0;
  bit stop = 0;
  int unsigned period = 480;
  int unsigned idle_percent = 10;
  int unsigned idle_max = 2;
  longint anchor = 0;
  int unsigned sent = 0;

  function new(virtual cq_axis_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tlast = 0;
    vif.tdata = '0;
  endfunction

  // Drop everything queued, as a reset does
  function void flush();
    pending.delete();
    stop = 1;
  endfunction

  task run();
    forever begin
      while (pending.size() == 0) begin
        busy = 0;
        @(negedge vif.clk);
      end
      busy = 1;
      stop = 0;
      drive(pending.pop_front());
    end
  endtask

  // Wait for the arrival time, then send the beats
  task drive(cq_round r);
    longint start;
    if (r.idle_before != 0) anchor = env.cycle + r.idle_before;
    else if (r.asap || anchor + period + r.jitter < env.cycle) anchor = env.cycle;
    else anchor += period;
    start = anchor + r.jitter;
    while (env.cycle < start && !stop) @(negedge vif.clk);
    env.on_round_start(r);
    for (int i = 0; i < r.beats.size() && !stop; i++) begin
      @(negedge vif.clk);
      idle();
      if (i != 0 && $urandom_range(99) < idle_percent) begin
        repeat ($urandom_range(idle_max, 1)) @(negedge vif.clk);
      end
      vif.tvalid = 1;
      vif.tdata = r.beats[i];
      vif.tlast = r.lasts[i];
      if (i == 0) r.present_cycle = env.cycle;
      forever begin
        @(posedge vif.clk);
        if (stop) break;
        if (vif.tready === 1'b1) break;
      end
      if (stop) break;
      env.on_beat(r, i, r.beats[i], r.lasts[i]);
    end
    @(negedge vif.clk);
    idle();
    if (!stop) sent++;
  endtask

  // Present the first beat of a round at once, for the cycle after reset
  task send_now(cq_round r);
    direct = 1;
    stop = 0;
    anchor = env.cycle;

    // Drive the first beat with nonblocking assignments, because the caller may resume at a
    // clock edge and the ingest must take the beat at the next edge, not at this one
    vif.tvalid <= 1;
    vif.tdata <= r.beats[0];
    vif.tlast <= r.lasts[0];
    r.present_cycle = env.cycle;
    env.on_round_start(r);
    for (int i = 0; i < r.beats.size(); i++) begin
      if (i != 0) begin
        @(negedge vif.clk);
        vif.tvalid = 1;
        vif.tdata = r.beats[i];
        vif.tlast = r.lasts[i];
      end
      forever begin
        @(posedge vif.clk);
        if (vif.tready === 1'b1) break;
      end
      env.on_beat(r, i, r.beats[i], r.lasts[i]);
    end
    @(negedge vif.clk);
    idle();
    sent++;
    direct = 0;
  endtask

  // Present the first beats of a round and stop, leaving the rest of it unsent
  task send_beats(cq_round r, int unsigned beats);
    for (int i = 0; i < beats; i++) begin
      @(negedge vif.clk);
      vif.tvalid = 1;
      vif.tdata = r.beats[i];
      vif.tlast = r.lasts[i];
      do @(posedge vif.clk); while (vif.tready !== 1'b1);
      env.on_beat(r, i, r.beats[i], r.lasts[i]);
    end
    @(negedge vif.clk);
    idle();
  endtask

  task wait_done();
    while (pending.size() != 0 || busy || direct) @(negedge vif.clk);
  endtask
endclass
