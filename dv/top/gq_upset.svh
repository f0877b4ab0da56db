class gq_upset;
  static virtual gq_upset_if vif;
  gq_env                     env;
  virtual gq_tb_if           tb;
  bit                        used[string];  // words flipped in this run

  // Request kinds, as the agent decodes them
  localparam int KIND_WBANK = 0;
  localparam int KIND_HIST = 1;
  localparam int KIND_PM = 2;
  localparam int KIND_TMR = 3;
  localparam int KIND_DECIDE = 4;
  localparam int KIND_PERMIT = 5;
  localparam int KIND_RING0 = 6;
  localparam int KIND_WITHHOLD = 7;
  localparam int KIND_TAG = 8;
  localparam int KIND_MEMCTL = 10;

  // Memory control units, as the agent decodes them
  localparam int CTL_BANK_INIT = 0;
  localparam int CTL_BANK_WB = 1;

  // Memory classes, as the model and the counters number them
  localparam int MEM_WBANK = 0;
  localparam int MEM_HIST = 1;
  localparam int MEM_PM = 2;

  localparam int DATA_BITS = 256;
  localparam int TMR_ARMED = 0;  // voted register of the armed flag

  // Bank port and post-mortem capture units, the last TMR_PORT units ahead of the walk's
  localparam int TMR_PORT = 5;
  localparam int PORT_ISSUED = 0;  // register file's request issued
  localparam int PORT_COMMAND = 1;  // bit 1 command, bit 0 direction
  localparam int PORT_PEND = 2;  // weight store's request pending
  localparam int PORT_ANSWER = 3;  // bit 3 acknowledge, 2 error, 1 and 0 read stages
  localparam int PORT_CAPTURE = 4;  // bit 1 frozen, bit 0 counting

  function new(gq_env env);
    this.env = env;
    tb = env.vif;
    lock = new(1);
    if (vif == null) gq_log::fatal("upset agent not connected");
  endfunction

  // AGENT REQUESTS
  // The agent runs in the same time step, so a picosecond later the request is done. The agent
  // wakes once per time step and sees only the last request posted in it, so requests from
  // parallel threads take turns.
  semaphore lock;
  int       turns_waited;  // requests that found another in progress

  task request(int op, int kind, int unit, int index, int address, int bit0, int bit1, int copies,
               output logic [511:0] word);
    int count_before;
    if (lock.try_get(1) == 0) begin
      turns_waited++;
      lock.get(1);
    end
    count_before = vif.hits;
    vif.op = op;
    vif.kind = kind;
    vif.unit = unit;
    vif.index = index;
    vif.address = address;
    vif.bit0 = bit0;
    vif.bit1 = bit1;
    vif.copies = copies;
    vif.requests++;
    #1;
    if (vif.hits != count_before + 1)
      gq_log::error($sformatf(
                    "upset request kind %0d unit %0d index %0d reached %0d hooks",
                    kind,
                    unit,
                    index,
                    vif.hits - count_before
                    ));
    word = vif.word;
    lock.put(1);
  endtask

  task flip(int kind, int unit, int index, int address, int bit0, int bit1 = -1);
    logic [511:0] word;
    if (bit1 >= 0) sample_armed();
    request(0, kind, unit, index, address, bit0, bit1, 0, word);
  endtask

  task peek(int kind, int unit, int index, int address, output logic [511:0] word);
    request(1, kind, unit, index, address, 0, -1, 0, word);
  endtask

  task upset(int kind, int unit, int index, int bit0, int copies);
    logic [511:0] word;
    request(0, kind, unit, index, 0, bit0, -1, copies, word);
  endtask

  // The agent suppresses the next decision strobe of the cavity and counts it in
  // withheld_count.
  task withhold(int cav);
    logic [511:0] word;
    request(0, KIND_WITHHOLD, 0, cav, 0, 0, -1, 0, word);
  endtask

  function int port_unit(int which);
    return vif.tmr_walk - TMR_PORT + which;
  endfunction

  // MEMORY CONTROL FLAGS
  // A voted flag is named by unit, index and address as the agent takes them. The copies are
  // peeked before and after the upset, so differ_before and differ_after tell whether any copy
  // disagreed with copy a.
  task upset_voted_copy(int unit, int index, int address, int copy, output bit differ_before,
                        output bit differ_after);
    logic [511:0] word;
    request(1, KIND_MEMCTL, unit, index, address, 0, -1, 0, word);
    differ_before = word[255:0] != 0;
    request(0, KIND_MEMCTL, unit, index, address, 0, -1, 1 << copy, word);
    differ_after = word[255:0] != 0;
  endtask

  // Toggles a single control flop and returns its value after the toggle.
  task toggle_flop(int unit, int index, output bit value);
    logic [511:0] word;
    request(0, KIND_MEMCTL, unit, index, 0, 0, -1, 0, word);
    value = word[0];
  endtask

  // MEMORY MAP
  // A memory is named by kind, unit and index, as the agent takes them.
  function void memories(int memory_class, ref int kinds[$], ref int unit_list[$],
                         ref int indexes[$]);
    kinds.delete();
    unit_list.delete();
    indexes.delete();
    if (memory_class == MEM_WBANK) begin
      for (int bank = 0; bank < 2; bank++)
      for (int half = 0; half < 2; half++) begin
        kinds.push_back(KIND_WBANK);
        unit_list.push_back(bank);
        indexes.push_back(half);
      end
    end else if (memory_class == MEM_HIST) begin
      for (int layer = vif.hist_first; layer < env.n_layers; layer++)
      for (int port = 0; port < vif.hist_ports[layer]; port++) begin
        kinds.push_back(KIND_HIST);
        unit_list.push_back(layer);
        indexes.push_back(port);
      end
    end else begin
      for (int word = 0; word < 3; word++) begin
        kinds.push_back(KIND_PM);
        unit_list.push_back(word);
        indexes.push_back(0);
      end
    end
  endfunction

  function int depth_of(int kind, int unit, int index);
    if (kind == KIND_WBANK) return vif.bank_depth;
    if (kind == KIND_HIST) return vif.hist_depth[unit][index];
    return vif.pm_depth;
  endfunction

  function int width_of(int kind, int unit = 1);
    if (kind == KIND_WBANK) return vif.bank_width;
    if (kind == KIND_HIST) return vif.hist_width[unit];
    return vif.pm_width;
  endfunction

  // Ring word address {cavity within the port, slot}, with 2^(layer+1) slots per cavity. The
  // layer-0 ring in memory is not addressed this way, and only random errors go there.
  function int ring_port(int layer, int cav);
    return (vif.hist_ports[layer] == 2 && cav >= vif.hist_base[layer][1]) ? 1 : 0;
  endfunction

  function int ring_address(int layer, int cav, int slot);
    int slots = 2 << layer;
    return (cav - vif.hist_base[layer][ring_port(layer, cav)]) * slots + (slot % slots);
  endfunction

  function int ring_owner(int layer, int port, int address);
    if (layer == 0) return address;
    return vif.hist_base[layer][port] + address / (2 << layer);
  endfunction

  function string key(int kind, int unit, int index, int address);
    return $sformatf("%0d.%0d.%0d.%0d", kind, unit, index, address);
  endfunction

  function int corr_counter(int memory_class);
    string names[3] = '{"ECC_CORR_WBANK", "ECC_CORR_HIST", "ECC_CORR_PM"};
    return gq_regs::offset(names[memory_class]);
  endfunction

  function int uncorr_counter(int memory_class);
    string names[3] = '{"ECC_UNCORR_WBANK", "ECC_UNCORR_HIST", "ECC_UNCORR_PM"};
    return gq_regs::offset(names[memory_class]);
  endfunction

  // ARMED FLAG
  // From the cycle of the first double-bit flip on, the voted value of the flag's three copies
  // goes to the scoreboard once per cycle.
  bit sampling;

  task sample_armed();
    if (sampling) return;
    sampling = 1;
    if (vif.tmr_width[TMR_ARMED] != 1)
      gq_log::error($sformatf("the armed flag hook is %0d bits wide", vif.tmr_width[TMR_ARMED]));
    fork
      forever begin
        logic [511:0] copies;
        longint cycle;
        bit a, b, c;
        cycle = tb.cycle;
        if (tb.active()) begin
          request(1, KIND_TMR, TMR_ARMED, 0, 0, 0, -1, 0, copies);
          a = copies[256];
          b = a ^ copies[0];
          c = a ^ copies[128];
          env.sb.note_block_armed(cycle, (a & b) | (a & c) | (b & c));
        end
        @(negedge tb.clk);
      end
    join_none
  endtask

  // DOUBLE-BIT ERRORS
  // Plants two flipped bits at the next falling edge and waits until the environment has
  // reported the flag to the model. Returns the cycles from the planting to the cycle in which
  // the flag showed, or -1.
  task plant_double(int kind, int unit, int index, int address, int bit0, int bit1,
                    int memory_class, int cav_mask, int limit, output int latency,
                    output logic [511:0] word);
    longint planted;
    int flags;
    latency = -1;
    env.watch_uncorrectable(memory_class, cav_mask);
    @(negedge tb.clk);
    if (tb.irq !== 1'b0) gq_log::error("irq is already high before a double-bit error");
    flags = env.ecc_flags;
    flip(kind, unit, index, address, bit0, bit1);
    word = vif.word;
    used[key(kind, unit, index, address)] = 1;
    planted = tb.cycle;
    while (env.ecc_flags == flags && tb.cycle < planted + limit) @(negedge tb.clk);
    if (env.ecc_flags == flags) begin
      gq_log::error($sformatf(
                    "double-bit error in memory %0d/%0d/%0d word %0d not flagged within %0d cycles",
                    kind,
                    unit,
                    index,
                    address,
                    limit
                    ));
      return;
    end
    latency = int'(env.ecc_shown[flags] - planted);
    gq_log::info($sformatf(
                 "double-bit error in memory %0d/%0d/%0d word %0d (bits %0d, %0d) planted at %0d, shown %0d cycles later, edge at the end of cycle %0d"
                     ,
                 kind,
                 unit,
                 index,
                 address,
                 bit0,
                 bit1,
                 planted,
                 latency,
                 env.ecc_edges[flags]
                 ));
  endtask
endclass
