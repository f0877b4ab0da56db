class gq_permit_monitor;
  virtual gq_tb_if vif;
  gq_scoreboard    sb;
  int              n_cav;

  bit              up                                                                     [8];
  longint          reported_for                                                           [8];
  int              sum_mismatch;
  bit              irq_before;
  int              copy_errors;
  int              reset_errors;
  int              phase_errors;
  longint          copy_free_until;  // a pin flop upset lets the copies differ until then
  bit              paused;

  // DROPS BY THE PIN RULE
  int              net_worst;
  int              backstop_worst;
  int              net_drops;
  int              backstop_drops;
  int              drop_cav                                                               [$];
  longint          drop_cycle                                                             [$];
  longint          drop_event                                                             [$];
  int              drop_cause                                                             [$];

  localparam int COPY_ERROR_LIMIT = 10;

  function new(virtual gq_tb_if vif, gq_scoreboard sb, int n_cav);
    this.vif = vif;
    this.sb = sb;
    this.n_cav = n_cav;
    net_worst = -1;
    backstop_worst = -1;
    for (int c = 0; c < 8; c++) reported_for[c] = -1;
  endfunction

  function void clear_drops();
    drop_cav.delete();
    drop_cycle.delete();
    drop_event.delete();
    drop_cause.delete();
  endfunction

  function int phase_of(longint cycle);
    return int'((cycle - vif.first_cycle) & 7);
  endfunction

  // Called by the scoreboard at every falling edge, after it has fed the model.
  function void sample ();
    longint now = vif.cycle;
    logic [7:0] p0 = vif.permit0;
    logic [7:0] p1 = vif.permit1;
    logic [7:0] p2 = vif.permit2;
    logic [2:0] s = vif.permit_sum;
    logic [7:0] voted;
    logic voted_sum;
    bit high;

    if (paused) return;
    if (!vif.active()) begin
      check_reset_outputs();
      for (int c = 0; c < 8; c++) up[c] = 0;
      irq_before   = 0;
      sum_mismatch = 0;
      return;
    end

    // COPIES
    if ($isunknown({p0, p1, p2, s})) begin
      copy_error($sformatf("permit copies carry X: %b %b %b sum %b", p0, p1, p2, s));
      return;
    end
    if ((p0 != p1 || p1 != p2 || s[0] != s[1] || s[1] != s[2]) && now > copy_free_until)
      copy_error($sformatf("permit copies disagree: %b %b %b sum %b", p0, p1, p2, s));
    voted = (p0 & p1) | (p0 & p2) | (p1 & p2);
    voted_sum = (s[0] & s[1]) | (s[0] & s[2]) | (s[1] & s[2]);
    if ((voted >> n_cav) != 0) copy_error($sformatf("permits above the build toggle: %b", voted));

    // PHASE
    high = phase_of(now) < 4;
    if (!high) begin
      if (voted != 0 || voted_sum) begin
        phase_errors++;
        if (phase_errors <= COPY_ERROR_LIMIT)
          gq_log::error(
              $sformatf(
              "permit high in the low half (phase %0d): %b sum %0d", phase_of(now), voted, voted_sum
              ));
      end
    end else begin
      bit all_up = 1;
      for (int c = 0; c < n_cav; c++) begin
        if (up[c] && !voted[c]) dropped(c, now);
        else if (!up[c] && voted[c]) restarted(c, now);
        up[c] = voted[c];
        if (sb.cav_en[c] && !up[c]) all_up = 0;
        if (up[c] != sb.exp_up[c] && now > sb.exp_cycle[c] + sb.exp_bound[c] &&
            reported_for[c] != sb.exp_cycle[c]) begin
          reported_for[c] = sb.exp_cycle[c];
          gq_log::error($sformatf(
                        "permit of cavity %0d is %0s, but the model changed it at cycle %0d (cause %0b, bound %0d)"
                            ,
                        c,
                        up[c] ? "toggling" : "dropped",
                        sb.exp_cycle[c],
                        sb.exp_cause[c],
                        sb.exp_bound[c]
                        ));
        end
      end
      if (voted_sum != (sb.cav_en != 0 && all_up)) sum_mismatch++;
      else sum_mismatch = 0;
      if (sum_mismatch == 3)
        gq_log::error($sformatf(
                      "summary permit %0d against cavity permits %b and CAV_EN 0x%02x",
                      voted_sum,
                      voted,
                      sb.cav_en
                      ));
    end

    // SWAPS
    if (vif.irq === 1'b1 && !irq_before && sb.irq_taken != now) begin
      if (sb.swap_pending) sb.post_swap(now - 1);
      else if (sb.irq_enable == gq_regs::field("IRQ_SWAP"))
        gq_log::error("irq rose with only the swap interrupt enabled and no swap pending");
    end
    irq_before = vif.irq === 1'b1;
  endfunction

  function void copy_error(string message);
    copy_errors++;
    if (copy_errors <= COPY_ERROR_LIMIT) gq_log::error(message);
  endfunction

  // Every output is 0 while the block is in reset.
  function void check_reset_outputs();
    bit bad = vif.s_axis_tready !== 0 || vif.pready !== 0 || vif.pslverr !== 0 ||
        vif.m_axi_awvalid !== 0 || vif.m_axi_wvalid !== 0 || vif.m_axi_bready !== 0 ||
        vif.permit0 !== 0 || vif.permit1 !== 0 || vif.permit2 !== 0 || vif.permit_sum !== 0 ||
        vif.irq !== 0 || vif.prdata !== 0;
    if (!bad) return;
    reset_errors++;
    if (reset_errors <= COPY_ERROR_LIMIT)
      gq_log::error($sformatf(
                    "output not 0 in reset: tready %b pready %b pslverr %b awvalid %b wvalid %b bready %b permits %b %b %b sum %b irq %b prdata %h"
                        ,
                    vif.s_axis_tready,
                    vif.pready,
                    vif.pslverr,
                    vif.m_axi_awvalid,
                    vif.m_axi_wvalid,
                    vif.m_axi_bready,
                    vif.permit0,
                    vif.permit1,
                    vif.permit2,
                    vif.permit_sum,
                    vif.irq,
                    vif.prdata
                    ));
  endfunction

  function void dropped(int c, longint now);
    int latency;
    int cause;
    if (sb.exp_up[c] && now <= sb.down_seen[c] + gq_scoreboard::CONFIG_BOUND) return;
    if (sb.exp_up[c]) begin
      gq_log::error($sformatf(
                    "permit of cavity %0d dropped with no trip, disable or reset in the model", c));
      return;
    end
    latency = int'(now - sb.exp_cycle[c]);
    cause   = sb.exp_cause[c];
    drop_cav.push_back(c);
    drop_cycle.push_back(now);
    drop_event.push_back(sb.exp_cycle[c]);
    drop_cause.push_back(cause);
    if (latency < 2)
      gq_log::error($sformatf(
                    "permit of cavity %0d dropped %0d cycles after its trip event", c, latency));
    if (cause[1]) begin
      backstop_drops++;
      if (latency > backstop_worst) backstop_worst = latency;
      if (latency > gq_scoreboard::BACKSTOP_TARGET)
        gq_log::error($sformatf(
                      "backstop drop of cavity %0d took %0d cycles, target %0d",
                      c,
                      latency,
                      gq_scoreboard::BACKSTOP_TARGET
                      ));
    end else if (cause[0]) begin
      net_drops++;
      if (latency > net_worst) net_worst = latency;
      if (latency > gq_scoreboard::NET_TARGET)
        gq_log::error($sformatf(
                      "network drop of cavity %0d took %0d cycles, target %0d",
                      c,
                      latency,
                      gq_scoreboard::NET_TARGET
                      ));
    end
    gq_log::info(
        $sformatf(
        "permit of cavity %0d dropped, %0d cycles after the event (cause %0b)", c, latency, cause));
  endfunction

  // A latch cleared and set again within a few cycles lets one high phase through.
  function void restarted(int c, longint now);
    if (!sb.exp_up[c] && now > sb.up_seen[c] + gq_scoreboard::CONFIG_BOUND)
      gq_log::error($sformatf("permit of cavity %0d toggles while the model holds it dropped", c));
  endfunction

  function string latency_line();
    string network = net_worst < 0 ? "none" : $sformatf("%0d", net_worst);
    string backstop = backstop_worst < 0 ? "none" : $sformatf("%0d", backstop_worst);
    return $sformatf("LATENCY network %s backstop %s", network, backstop);
  endfunction
endclass
