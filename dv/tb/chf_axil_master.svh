// ============================================================================
// chf_axil_master.svh : AXI4-Lite master on the register slave
// ============================================================================

class chf_axil_master;
  virtual chf_axil_if vif;
  virtual chf_tb_if   tb;
  semaphore           lock;
  chf_rng             rng;

  // AW and W start up to this many cycles apart, in either order
  int                 stagger_max   = 0;
  int                 ready_pct     = 100;
  int                 timeout       = 4000;
  longint             last_cycle;
  longint             accept_cycle;
  longint             transactions;

  function new(virtual chf_axil_if vif, virtual chf_tb_if tb, bit [63:0] seed);
    this.vif = vif;
    this.tb  = tb;
    lock     = new(1);
    rng      = new(seed);
  endfunction

  function void drive_idle();
    vif.req         = '0;
    vif.req.b_ready = 1'b1;
    vif.req.r_ready = 1'b1;
  endfunction

  task write(bit [31:0] address, bit [31:0] data, output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    int aw_delay;
    int w_delay;
    int count;
    lock.get(1);
    aw_done  = 0;
    w_done   = 0;
    aw_delay = (stagger_max > 0) ? rng.range(0, stagger_max) : 0;
    w_delay  = (stagger_max > 0) ? rng.range(0, stagger_max) : 0;
    count    = 0;
    resp     = 2'b11;

    // Address and data
    while (!(aw_done && w_done)) begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        drive_idle();
        lock.put(1);
        return;
      end
      vif.req.aw_valid = !aw_done && count >= aw_delay;
      vif.req.aw.addr  = address;
      vif.req.aw.prot  = 3'b000;
      vif.req.w_valid  = !w_done && count >= w_delay;
      vif.req.w.data   = data;
      vif.req.w.strb   = 4'hF;
      vif.req.b_ready  = 1'b0;
      #1;
      if (vif.req.aw_valid && vif.resp.aw_ready) aw_done = 1;
      if (vif.req.w_valid && vif.resp.w_ready) w_done = 1;
      if (aw_done && w_done) accept_cycle = tb.cycle;
      count++;
      if (count > timeout) begin
        tb_error($sformatf("AXI-Lite write to %03h not accepted", address));
        drive_idle();
        lock.put(1);
        return;
      end
    end

    // Response
    count = 0;
    forever begin
      @(negedge vif.clk_i);
      vif.req.aw_valid = 1'b0;
      vif.req.w_valid  = 1'b0;
      if (!vif.rst_ni) break;
      vif.req.b_ready = rng.chance(ready_pct);
      #1;
      if (vif.resp.b_valid && vif.req.b_ready) begin
        resp = vif.resp.b_resp;
        break;
      end
      if (++count > timeout) begin
        tb_error($sformatf("AXI-Lite write to %03h got no response", address));
        break;
      end
    end
    last_cycle = tb.cycle;
    transactions++;
    @(negedge vif.clk_i);
    drive_idle();
    lock.put(1);
  endtask

  task read(bit [31:0] address, output bit [31:0] data, output bit [1:0] resp);
    int count;
    lock.get(1);
    count = 0;
    data  = '0;
    resp  = 2'b11;

    // Address
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        drive_idle();
        lock.put(1);
        return;
      end
      vif.req.ar_valid = 1'b1;
      vif.req.ar.addr  = address;
      vif.req.ar.prot  = 3'b000;
      vif.req.r_ready  = 1'b0;
      #1;
      if (vif.resp.ar_ready) break;
      if (++count > timeout) begin
        tb_error($sformatf("AXI-Lite read of %03h not accepted", address));
        drive_idle();
        lock.put(1);
        return;
      end
    end

    // Data
    count = 0;
    forever begin
      @(negedge vif.clk_i);
      vif.req.ar_valid = 1'b0;
      if (!vif.rst_ni) break;
      vif.req.r_ready = rng.chance(ready_pct);
      #1;
      if (vif.resp.r_valid && vif.req.r_ready) begin
        data = vif.resp.r.data;
        resp = vif.resp.r.resp;
        break;
      end
      if (++count > timeout) begin
        tb_error($sformatf("AXI-Lite read of %03h got no data", address));
        break;
      end
    end
    last_cycle = tb.cycle;
    transactions++;
    @(negedge vif.clk_i);
    drive_idle();
    lock.put(1);
  endtask
endclass

// ============================================================================
// Interrupt monitor
// ============================================================================

class chf_irq_monitor;
  virtual chf_tb_if tb;
  bit               level;
  longint           rises;
  longint           last_rise;
  longint           last_fall;
  longint           first_rise;

  function new(virtual chf_tb_if tb);
    this.tb = tb;
    clear();
  endfunction

  function void clear();
    level      = 0;
    rises      = 0;
    last_rise  = -1;
    last_fall  = -1;
    first_rise = -1;
  endfunction

  task run();
    forever begin
      @(negedge tb.clk_i);
      #1;
      if (!tb.rst_n) begin
        level = 0;
        continue;
      end
      if (tb.irq === 1'bx || tb.irq === 1'bz) tb_error("irq_o is unknown after reset");
      if (tb.irq && !level) begin
        rises++;
        last_rise = tb.cycle;
        if (first_rise < 0) first_rise = tb.cycle;
      end
      if (!tb.irq && level) last_fall = tb.cycle;
      level = tb.irq;
    end
  endtask

  task wait_level(bit value, int timeout, output bit seen);
    seen = 0;
    repeat (timeout) begin
      @(negedge tb.clk_i);
      #2;
      if (level == value) begin
        seen = 1;
        return;
      end
    end
  endtask
endclass
