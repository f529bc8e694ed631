// Register port driver

class cq_apb_driver;
  virtual cq_apb_if vif;
  cq_env env;
  bit locked = 0;
  int unsigned accesses = 0;

  function new(virtual cq_apb_if vif, cq_env env);
    this.vif = vif;
    this.env = env;
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One APB4 access, setup then access phase until pready
  task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit error, input bit at_once = 0);
    int unsigned waits = 0;
    while (locked) @(posedge vif.clk);
    locked = 1;
    // Drive an access that starts at a clock edge after that edge, as the stream driver does
    if (!at_once) @(negedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? 4'hF : 4'h0;
    vif.pprot <= '0;
    @(negedge vif.clk);
    vif.penable = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == 2000) env.fail($sformatf("APB access to %h waits for pready", addr));
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    accesses++;
    env.on_apb(write, addr, wdata, rdata, error);
    @(negedge vif.clk);
    idle();
    locked = 0;
  endtask

  // Write, checking the error response
  task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0, bit at_once = 0);
    bit [31:0] rdata;
    bit error;
    access(1, addr, data, rdata, error, at_once);
    if (error !== expect_error) begin
      env.fail($sformatf("APB write %h = %h: pslverr %0d, expected %0d", addr, data, error, expect_error));
    end
  endtask

  // Read, compared with the model where it knows the value
  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
    bit error;
    access(0, addr, 0, data, error);
    if (error !== expect_error) begin
      env.fail($sformatf("APB read %h: pslverr %0d, expected %0d", addr, error, expect_error));
    end
  endtask
endclass
