class gq_timing_receiver;
  virtual gq_tb_if vif;
  gq_scoreboard    sb;
  int              period;
  longint          next_tick;  // cycle of the next strobe
  longint          time_value;
  bit              running;
  int              ticks;

  function new(virtual gq_tb_if vif, gq_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    period = 1332;
    time_value = 64'h0000_0123_89AB_0000;
  endfunction

  function void start(longint first_tick);
    next_tick = first_tick;
    running   = 1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  // The tick in cycle n gives offset 0 in cycle n + 1, which is the cycle the model takes.
  task run();
    vif.tm_tick <= 0;
    vif.tm_time <= time_value;
    forever begin
      @(negedge vif.clk);
      if (!running || !vif.active() || vif.cycle + 1 != next_tick) begin
        if (running && next_tick <= vif.cycle) next_tick += period;
        continue;
      end
      @(posedge vif.clk);
      time_value++;
      vif.tm_tick <= 1;
      vif.tm_time <= time_value;
      @(posedge vif.clk);
      vif.tm_tick <= 0;
      vif.tm_time <= 64'($urandom()) << 32 | 64'($urandom());
      @(negedge vif.clk);
      if (vif.active() && vif.cycle - 1 >= vif.first_cycle) begin
        sb.post_tick(vif.cycle, time_value);
        gq_log::debug($sformatf("tick in cycle %0d", vif.cycle - 1));
        ticks++;
      end
      next_tick += period;
    end
  endtask
endclass
