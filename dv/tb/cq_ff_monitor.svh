// Feed-forward monitor with ready backpressure

class cq_ff_monitor;
  virtual cq_ff_if vif;
  cq_env env;
  int unsigned stall_percent = 0;
  bit hold = 0;
  int unsigned transfers = 0;

  function new(virtual cq_ff_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  // Drive ready at random
  task drive();
    vif.ready = 0;
    forever begin
      @(negedge vif.clk);
      vif.ready = !hold && ($urandom_range(99) >= stall_percent);
    end
  endtask

  // Take transfers and check the handshake
  task watch();
    bit presented = 0;
    bit was_stalled = 0;
    longint present_cycle = 0;
    cq_ff_payload_t held;
    forever begin
      @(posedge vif.clk);
      if (!env.probe.rst_n) begin
        presented = 0;
        was_stalled = 0;
        continue;
      end
      if (was_stalled) begin
        if (vif.valid !== 1'b1) env.fail("ff_valid dropped before ff_ready");
        else if (vif.payload !== held) env.fail("ff_payload changed while stalled");
      end
      was_stalled = 0;
      if (vif.valid === 1'b1) begin
        if (!presented) begin
          presented = 1;
          present_cycle = env.cycle;
        end
        if (vif.ready === 1'b1) begin
          transfers++;
          env.on_ff(vif.payload, present_cycle);
          presented = 0;
        end else begin
          was_stalled = 1;
          held = vif.payload;
        end
      end
    end
  endtask
endclass
