// Commit and record monitors on the internal ports

class cq_result_monitor;
  virtual cq_probe_if vif;
  cq_env env;

  function new(virtual cq_probe_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  task watch();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (vif.commit_valid === 1'b1 && vif.commit_ready === 1'b1) env.on_commit(vif.commit_data);
      if (vif.record_valid === 1'b1 && vif.record_ready === 1'b1) env.on_record(vif.record_data);
    end
  endtask
endclass
