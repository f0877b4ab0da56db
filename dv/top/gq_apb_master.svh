class gq_apb_master;
  virtual gq_tb_if vif;
  gq_scoreboard    sb;
  semaphore        lock;
  int              idle_max;  // random idle cycles before a transfer
  int              transfers;
  int              bank_waits_max;
  int              stuck_limit;

  function new(virtual gq_tb_if vif, gq_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    lock = new(1);
    stuck_limit = 4000;
  endfunction

  function void idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.pstrb <= 0;
  endfunction

  // Signals change after the rising edge and are sampled at the falling edge, as in every
  // agent here.
  task automatic transfer(bit write, int addr, int data, bit [3:0] strb, output int rdata,
                          output bit error, output longint done, output bit aborted,
                          input bit checked = 1);
    int waits = 0;
    longint start;
    lock.get(1);
    aborted = 0;
    rdata   = 0;
    error   = 0;
    while (!vif.active()) @(negedge vif.clk);
    if (idle_max > 0) repeat ($urandom_range(idle_max, 0)) @(posedge vif.clk);

    // SETUP PHASE
    @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= 12'(addr);
    vif.pwdata <= write ? data : $urandom();
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom());
    @(negedge vif.clk);
    start = vif.cycle;
    if (checked && write && strb == 4'hF && (addr & 'hFFC) == gq_regs::BANK_CMD)
      sb.post_bank_access(start + 1, data);

    // ACCESS PHASE
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(negedge vif.clk);
      if (!vif.active()) begin
        aborted = 1;
        break;
      end
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits > stuck_limit) begin
        gq_log::error($sformatf("APB access to 0x%03x waits for pready for %0d cycles", addr, waits
                      ));
        aborted = 1;
        break;
      end
      @(posedge vif.clk);
    end
    done  = vif.cycle;
    rdata = vif.prdata;
    error = vif.pslverr;
    @(posedge vif.clk);
    idle();
    lock.put(1);
    if (aborted) return;

    transfers++;
    if (!checked) return;
    if (^vif.prdata === 1'bx && !write) gq_log::error($sformatf("read of 0x%03x returned X", addr));
    if (write) sb.post_write(addr, data, strb, error, done);
    else sb.post_read(addr, rdata, error, done);
    check_waits(write, addr, waits, start);
  endtask

  // Only BANK_CMD may hold pready low, for at most 40 cycles once the init pass is over.
  function void check_waits(bit write, int addr, int waits, longint start);
    if (write && (addr & 'hFFC) == gq_regs::BANK_CMD) begin
      longint after_init = vif.first_cycle + 1024;
      longint from = start > after_init ? start : after_init;
      if (waits > bank_waits_max) bank_waits_max = waits;
      if (start + 1 + waits > from + 40)
        gq_log::error($sformatf(
                      "BANK_CMD took %0d wait states, beyond 40 cycles after the init pass", waits
                      ));
    end else if (waits != 0) begin
      gq_log::error($sformatf(
                    "%s of 0x%03x took %0d wait states", write ? "write" : "read", addr, waits));
    end
  endfunction

  task automatic write(int addr, int data);
    int rdata;
    bit error, aborted;
    longint done;
    transfer(1, addr, data, 4'hF, rdata, error, done, aborted);
  endtask

  task automatic write_status(int addr, int data, output bit error);
    int rdata;
    bit aborted;
    longint done;
    transfer(1, addr, data, 4'hF, rdata, error, done, aborted);
  endtask

  task automatic read(int addr, output int data, output bit error, output longint done);
    bit aborted;
    transfer(0, addr, 0, 4'h0, data, error, done, aborted);
  endtask

  // A read that the scoreboard does not compare, for figures the model does not hold.
  task automatic read_unchecked(int addr, output int data, output longint done);
    bit error, aborted;
    transfer(0, addr, 0, 4'h0, data, error, done, aborted, 0);
  endtask

  task automatic read_value(int addr, output int data);
    bit error;
    longint done;
    read(addr, data, error, done);
  endtask
endclass
