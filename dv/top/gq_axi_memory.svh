class gq_axi_memory;
  virtual gq_tb_if        vif;

  // BACKPRESSURE
  int                     aw_ready_percent;
  int                     w_ready_percent;
  int                     b_delay_max;
  int                     stall_per_mille;  // chance per cycle and channel of a long stall
  int                     stall_min;
  int                     stall_max;
  int                     exokay_percent;

  // ERROR INJECTION
  int                     error_burst;  // index of the burst that gets error_code, or -1
  int                     error_code;

  // STATE
  longint unsigned        mem[longint unsigned];
  longint unsigned        aw_queue                                                              [$];
  longint unsigned        w_queue                                                               [$];
  bit                     w_last_queue                                                          [$];
  longint                 b_due                                                                 [$];
  int                     b_code                                                                [$];
  int                     outstanding;
  int                     bursts;
  int                     beats;
  int                     responses;
  int                     w_in_burst;
  bit                     aw_ready;
  bit                     w_ready;
  bit                     b_valid;
  int                     b_valid_code;
  int                     aw_stall;
  int                     w_stall;
  int                     b_stall;
  bit                     was_active;

  // PROTOCOL TRACKING
  bit                     aw_waiting;
  longint                 aw_waiting_since;
  logic            [63:0] aw_held_addr;
  bit                     w_waiting;
  logic            [63:0] w_held_data;
  bit                     w_held_last;
  bit                     error_seen;
  longint                 error_cycle;
  int                     addresses;  // bursts whose address was accepted
  int                     allowed_after_error;  // bursts that had started at the error response
  bit                     expect_sequential;
  longint unsigned        expected_addr;

  // STATISTICS
  int                     max_outstanding;
  int                     longest_aw_stall;
  int                     longest_w_stall;
  int                     longest_b_wait;
  longint                 first_aw_cycle;
  longint                 last_b_cycle;

  function new(virtual gq_tb_if vif);
    this.vif = vif;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    error_burst = -1;
    error_code = 2;
    clear();
  endfunction

  function void clear();
    aw_queue.delete();
    w_queue.delete();
    w_last_queue.delete();
    b_due.delete();
    b_code.delete();
    outstanding = 0;
    w_in_burst = 0;
    b_valid = 0;
    aw_waiting = 0;
    w_waiting = 0;
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
  endfunction

  // A new drain starts at base, and every burst must follow the previous one.
  function void expect_drain(longint unsigned base);
    expect_sequential = 1;
    expected_addr = base;
    bursts = 0;
    beats = 0;
    responses = 0;
    addresses = 0;
    error_seen = 0;
    max_outstanding = 0;
    first_aw_cycle = -1;
  endfunction

  function longint unsigned read64(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 64'hDEAD_BEEF_DEAD_BEEF;
  endfunction

  function bit present(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  function int stall_length();
    return $urandom_range(stall_max, stall_min);
  endfunction

  task run();
    vif.m_axi_awready <= 0;
    vif.m_axi_wready <= 0;
    vif.m_axi_bvalid <= 0;
    vif.m_axi_bresp <= 0;
    vif.m_axi_bid <= 0;
    forever begin
      @(negedge vif.clk);
      if (!vif.active()) begin
        if (was_active) clear();
        was_active = 0;
        aw_ready = 0;
        w_ready = 0;
      end else begin
        was_active = 1;
        sample ();
        decide();
      end
      @(posedge vif.clk);
      vif.m_axi_awready <= aw_ready;
      vif.m_axi_wready <= w_ready;
      vif.m_axi_bvalid <= b_valid;
      vif.m_axi_bresp <= 2'(b_valid_code);
      vif.m_axi_bid <= 4'($urandom());
    end
  endtask

  function void sample ();
    longint now = vif.cycle;

    // AW CHANNEL
    if (aw_waiting && (vif.m_axi_awvalid !== 1'b1 || vif.m_axi_awaddr !== aw_held_addr))
      gq_log::error("AWVALID or AWADDR changed before AWREADY");
    if (vif.m_axi_awvalid === 1'b1 && !aw_waiting) aw_waiting_since = now;
    if (vif.m_axi_awvalid === 1'b1 && aw_ready) begin
      accept_address(now);
      aw_waiting = 0;
    end else begin
      aw_waiting   = vif.m_axi_awvalid === 1'b1;
      aw_held_addr = vif.m_axi_awaddr;
    end

    // W CHANNEL
    if (w_waiting && (vif.m_axi_wvalid !== 1'b1 || vif.m_axi_wdata !== w_held_data ||
                      vif.m_axi_wlast !== w_held_last))
      gq_log::error("WVALID, WDATA or WLAST changed before WREADY");
    if (vif.m_axi_wvalid === 1'b1 && w_ready) begin
      accept_data();
      w_waiting = 0;
    end else begin
      w_waiting   = vif.m_axi_wvalid === 1'b1;
      w_held_data = vif.m_axi_wdata;
      w_held_last = vif.m_axi_wlast;
    end

    // B CHANNEL
    if (b_valid && vif.m_axi_bready === 1'b1) begin
      // Bursts whose address or data had started when the error came are still completed.
      if (b_valid_code >= 2 && !error_seen) begin
        int by_data = (beats + (w_waiting ? 1 : 0) + 15) / 16;
        int by_address = addresses + (aw_waiting ? 1 : 0);
        error_seen = 1;
        error_cycle = now;
        allowed_after_error = by_data > by_address ? by_data : by_address;
      end
      void'(b_due.pop_front());
      void'(b_code.pop_front());
      outstanding--;
      responses++;
      last_b_cycle = now;
      b_valid = 0;
    end
    complete_bursts(now);
  endfunction

  function void accept_address(longint now);
    logic [63:0] addr = vif.m_axi_awaddr;
    if (error_seen && addresses >= allowed_after_error)
      gq_log::error($sformatf("burst at 0x%0h started after an error response", addr));
    addresses++;
    if (vif.m_axi_awid !== 0 || vif.m_axi_awlen !== 8'd15 || vif.m_axi_awsize !== 3'd3 ||
        vif.m_axi_awburst !== 2'd1 || vif.m_axi_awcache !== 0 || vif.m_axi_awprot !== 0)
      gq_log::error($sformatf(
                    "burst at 0x%0h: id %0d len %0d size %0d burst %0d cache %0d prot %0d",
                    addr,
                    vif.m_axi_awid,
                    vif.m_axi_awlen,
                    vif.m_axi_awsize,
                    vif.m_axi_awburst,
                    vif.m_axi_awcache,
                    vif.m_axi_awprot
                    ));
    if (addr[6:0] != 0 || 64'(addr[11:0]) + 128 > 4096)
      gq_log::error($sformatf("burst at 0x%0h is not 128-byte aligned or crosses 4 KB", addr));
    if (outstanding >= 4) gq_log::error("a fifth burst was issued with four outstanding");
    if (expect_sequential && addr != expected_addr)
      gq_log::error($sformatf("burst at 0x%0h, expected 0x%0h", addr, expected_addr));
    expected_addr = addr + 128;
    if (first_aw_cycle < 0) first_aw_cycle = now;
    aw_queue.push_back(addr);
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  endfunction

  function void accept_data();
    if (vif.m_axi_wstrb !== 8'hFF) gq_log::error("WSTRB is not all ones");
    if ((vif.m_axi_wlast === 1'b1) != (w_in_burst == 15))
      gq_log::error($sformatf("WLAST %0d on beat %0d of a burst", vif.m_axi_wlast, w_in_burst));
    w_in_burst = (w_in_burst + 1) % 16;
    w_queue.push_back(vif.m_axi_wdata);
    w_last_queue.push_back(vif.m_axi_wlast);
    beats++;
  endfunction

  // A burst is written once its address and all 16 beats are in. Data come in address order.
  function void complete_bursts(longint now);
    while (aw_queue.size() > 0 && w_queue.size() >= 16) begin
      longint unsigned addr = aw_queue.pop_front();
      int code = 0;
      for (int k = 0; k < 16; k++) begin
        mem[addr+8*k] = w_queue.pop_front();
        void'(w_last_queue.pop_front());
      end
      if (bursts == error_burst) code = error_code;
      else if (exokay_percent > 0 && $urandom_range(99, 0) < exokay_percent) code = 1;
      b_due.push_back(now + (b_delay_max > 0 ? $urandom_range(b_delay_max, 0) : 0));
      b_code.push_back(code);
      bursts++;
    end
  endfunction

  function void decide();
    longint now = vif.cycle;

    if (aw_stall > 0) aw_stall--;
    else if (stall_per_mille > 0 && $urandom_range(999, 0) < stall_per_mille) begin
      aw_stall = stall_length();
      if (aw_stall > longest_aw_stall) longest_aw_stall = aw_stall;
    end
    if (w_stall > 0) w_stall--;
    else if (stall_per_mille > 0 && $urandom_range(999, 0) < stall_per_mille) begin
      w_stall = stall_length();
      if (w_stall > longest_w_stall) longest_w_stall = w_stall;
    end
    if (b_stall > 0) b_stall--;
    else if (stall_per_mille > 0 && $urandom_range(999, 0) < stall_per_mille)
      b_stall = stall_length();

    aw_ready = aw_stall == 0 && $urandom_range(99, 0) < aw_ready_percent;
    w_ready  = w_stall == 0 && $urandom_range(99, 0) < w_ready_percent;
    if (!b_valid && b_due.size() > 0 && b_due[0] <= now && b_stall == 0) begin
      b_valid = 1;
      b_valid_code = b_code[0];
    end
    if (b_valid && b_due.size() > 0 && now - b_due[0] > longest_b_wait)
      longest_b_wait = int'(now - b_due[0]);
  endfunction
endclass
