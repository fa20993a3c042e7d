// Energy governor: a signed credit per angular region and one for the whole field. At every edge
// each credit is clipped to its cap, refilled at a tick and charged for a fired slot or an
// unexpected emission, with the settings in effect after the edge, and the permit for the coming
// edge is judged on the credits as they stand. Those settings are the active copy, or the shadow
// at an edge with load, which the tracker gives late, so we work out both and pick one at the end.
// At most four regions are charged at an edge, so the charge adders sit on four shared ports.
module kl_sc_governor
  import kl_sc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          kl_sc_cfg_if.governor  cfg,
          kl_sc_slot_if.governor slot,
          kl_sc_stat_if.governor stat
);
  // Two guard bits hold a refill over the largest credit and two charges under the smallest
  localparam int WIDE_W = CREDIT_W + 2;
  localparam int COPIES = 2;
  localparam int KEEP = 0;
  localparam int LOAD = 1;
  localparam int PORTS = 4;
  localparam int PORT_SLOT = 0;
  localparam int PORT_SLOT_OTHER = 1;
  localparam int PORT_LAST = 2;
  localparam int PORT_LAST_OTHER = 3;
  localparam logic TICK_RESET = REFILL_PERIOD_RESET <= 1;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;

  function automatic wide_t widen(input credit_t credit);
    return wide_t'(credit);
  endfunction

  function automatic credit_t saturate(input wide_t value);
    return (value < widen(CREDIT_MIN)) ? CREDIT_MIN : credit_t'(value);
  endfunction

  // Clip, then refill at a tick: min(min(C, CAP) + R, CAP) is min(C + R, CAP) for R >= 0
  function automatic logic over_cap(input wide_t current, input wide_t refill, input wide_t cap);
    wide_t excess;
    excess = current + refill + ~cap;  // C + R - CAP - 1
    return !excess[WIDE_W-1];
  endfunction

  // Settings after the edge, for either copy
  sched_cfg_t                       copy_cfg         [COPIES];
  wide_t                            pulse            [COPIES];
  wide_t                            pulse_twice      [COPIES];
  wide_t                            region_cap       [COPIES];
  wide_t                            global_cap       [COPIES];
  wide_t                            region_refill    [COPIES];
  wide_t                            global_refill    [COPIES];
  wide_t                            region_less      [COPIES];
  wide_t                            region_less_twice[COPIES];
  wide_t                            global_less      [COPIES];
  wide_t                            global_less_twice[COPIES];
  logic                             caps_hold        [COPIES];

  // Refill ticks
  // The tick of the coming edge is kept as a register, so the refill is a plain operand.
  logic       [REFILL_PERIOD_W-1:0] tick_count_q;
  logic       [REFILL_PERIOD_W-1:0] tick_count_d;
  logic                             tick_q;
  logic       [REFILL_PERIOD_W-1:0] tick_last        [COPIES];
  logic                             tick_next        [COPIES];

  assign copy_cfg[KEEP] = cfg.active;
  assign copy_cfg[LOAD] = cfg.shadow;
  assign tick_count_d   = tick_q ? '0 : tick_count_q + 1'b1;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      pulse[copy] = wide_t'(copy_cfg[copy].pulse_energy);
      pulse_twice[copy] = pulse[copy] <<< 1;
      region_cap[copy] = wide_t'(copy_cfg[copy].region_cap);
      global_cap[copy] = wide_t'(copy_cfg[copy].global_cap);
      region_refill[copy] = tick_q ? wide_t'(copy_cfg[copy].region_refill) : '0;
      global_refill[copy] = tick_q ? wide_t'(copy_cfg[copy].global_refill) : '0;
      region_less[copy] = region_cap[copy] - pulse[copy];
      region_less_twice[copy] = region_cap[copy] - pulse_twice[copy];
      global_less[copy] = global_cap[copy] - pulse[copy];
      global_less_twice[copy] = global_cap[copy] - pulse_twice[copy];
      caps_hold[copy] = (region_cap[copy] >= pulse[copy]) && (global_cap[copy] >= pulse[copy]);
      tick_last[copy] = (copy_cfg[copy].refill_period == '0) ? '0
          : copy_cfg[copy].refill_period - 1'b1;
      tick_next[copy] = tick_count_d >= tick_last[copy];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_q       <= TICK_RESET;
    end else begin
      tick_count_q <= tick_count_d;
      tick_q       <= cfg.load ? tick_next[LOAD] : tick_next[KEEP];
    end
  end

  // Last fired strobe, for the charge of an unexpected emission
  logic                last_valid_q;
  logic [REGION_W-1:0] last_region_q;
  logic [REGION_W-1:0] last_region_other_q;
  logic                last_two_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q        <= 1'b0;
      last_region_q       <= '0;
      last_region_other_q <= '0;
      last_two_q          <= 1'b0;
    end else if (slot.fired) begin
      last_valid_q        <= 1'b1;
      last_region_q       <= slot.region;
      last_region_other_q <= slot.region_other;
      last_two_q          <= slot.two_regions;
    end
  end

  // Credits
  credit_t credit_q[REGIONS];
  credit_t global_q;

  // Permit, on the credits before the edge against cap and pulse after it
  wide_t slot_credit;
  wide_t slot_other_credit;
  logic permit_copy[COPIES];

  assign slot_credit = widen(credit_q[slot.region]);
  assign slot_other_credit = widen(credit_q[slot.region_other]);

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      permit_copy[copy] = caps_hold[copy] && (slot_credit >= pulse[copy])
          && (!slot.two_regions || (slot_other_credit >= pulse[copy]))
          && (widen(global_q) >= pulse[copy]);
    end
  end

  assign slot.permit = cfg.load ? permit_copy[LOAD] : permit_copy[KEEP];

  // Clipped and refilled credit of every region, before any charge
  logic    region_over[COPIES][REGIONS];
  credit_t region_base[COPIES][REGIONS];

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int region = 0; region < REGIONS; region++) begin
        region_over[copy][region] =
            over_cap(widen(credit_q[region]), region_refill[copy], region_cap[copy]);
        region_base[copy][region] = region_over[copy][region] ? credit_t'(region_cap[copy])
            : credit_t'(widen(credit_q[region]) + region_refill[copy]);
      end
    end
  end

  // Charge ports
  // A slot fires only at an edge without load, so its ports use the active copy alone. The ports
  // of an unexpected emission take one charge, under either copy.
  logic    [REGION_W-1:0] port_region[ PORTS];
  wide_t                  port_credit[ PORTS];
  credit_t                slot_once  [ PORTS];
  credit_t                slot_twice [ PORTS];
  credit_t                last_once  [COPIES] [PORTS];

  assign port_region[PORT_SLOT] = slot.region;
  assign port_region[PORT_SLOT_OTHER] = slot.region_other;
  assign port_region[PORT_LAST] = last_region_q;
  assign port_region[PORT_LAST_OTHER] = last_region_other_q;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic over;
      port_credit[port] = widen(credit_q[port_region[port]]);
      over = region_over[KEEP][port_region[port]];
      slot_once[port] = saturate(
          over ? region_less[KEEP] : port_credit[port] + region_refill[KEEP] - pulse[KEEP]);
      slot_twice[port] = saturate(over ? region_less_twice[KEEP] :
                                  port_credit[port] + region_refill[KEEP] - pulse_twice[KEEP]);
      for (int copy = 0; copy < COPIES; copy++) begin
        over = region_over[copy][port_region[port]];
        last_once[copy][port] = saturate(
            over ? region_less[copy] : port_credit[port] + region_refill[copy] - pulse[copy]);
      end
    end
  end

  // Region update
  // A slot charges one port per region, since its two regions differ, and so does an unexpected
  // emission, so a region takes at most two charges. A fired slot comes latest and never with a
  // load, so it picks last.
  logic    unexpected_charge;
  credit_t credit_d[REGIONS];

  assign unexpected_charge = slot.unexpected && last_valid_q;

  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      logic    on_slot;
      logic    on_slot_other;
      logic    on_last;
      logic    on_last_other;
      logic    last_hit;
      credit_t with_slot;
      credit_t kept;
      credit_t loaded;
      on_slot = port_region[PORT_SLOT] == REGION_W'(region);
      on_slot_other = slot.two_regions && (port_region[PORT_SLOT_OTHER] == REGION_W'(region));
      on_last = port_region[PORT_LAST] == REGION_W'(region);
      on_last_other = last_two_q && (port_region[PORT_LAST_OTHER] == REGION_W'(region));
      last_hit = unexpected_charge && (on_last || on_last_other);
      if (last_hit) begin
        with_slot = on_slot ? slot_twice[PORT_SLOT] : slot_twice[PORT_SLOT_OTHER];
        kept = on_last ? last_once[KEEP][PORT_LAST] : last_once[KEEP][PORT_LAST_OTHER];
        loaded = on_last ? last_once[LOAD][PORT_LAST] : last_once[LOAD][PORT_LAST_OTHER];
      end else begin
        with_slot = on_slot ? slot_once[PORT_SLOT] : slot_once[PORT_SLOT_OTHER];
        kept = region_base[KEEP][region];
        loaded = region_base[LOAD][region];
      end
      if (slot.fired && (on_slot || on_slot_other)) begin
        credit_d[region] = with_slot;
      end else begin
        credit_d[region] = cfg.load ? loaded : kept;
      end
    end
  end

  // Global update
  wide_t   global_wide;
  logic    global_over  [COPIES];
  credit_t global_base  [COPIES];
  credit_t global_once  [COPIES];
  credit_t global_twice;
  credit_t global_kept;
  credit_t global_with_slot;
  credit_t global_loaded;
  credit_t global_d;

  assign global_wide = widen(global_q);

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      global_over[copy] = over_cap(global_wide, global_refill[copy], global_cap[copy]);
      global_base[copy] = global_over[copy] ? credit_t'(global_cap[copy])
          : credit_t'(global_wide + global_refill[copy]);
      global_once[copy] = saturate(
          global_over[copy] ? global_less[copy] : global_wide + global_refill[copy] - pulse[copy]);
    end
    global_twice = saturate(global_over[KEEP] ? global_less_twice[KEEP]
        : global_wide + global_refill[KEEP] - pulse_twice[KEEP]);
    global_kept = slot.unexpected ? global_once[KEEP] : global_base[KEEP];
    global_loaded = slot.unexpected ? global_once[LOAD] : global_base[LOAD];
    global_with_slot = slot.unexpected ? global_twice : global_once[KEEP];
    if (slot.fired) begin
      global_d = global_with_slot;
    end else begin
      global_d = cfg.load ? global_loaded : global_kept;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '{default: '0};
      global_q <= '0;
    end else begin
      credit_q <= credit_d;
      global_q <= global_d;
    end
  end

  // Read-back
  assign stat.global_credit = global_q;
  assign stat.region_credit = credit_q;

  logic unused_slot;
  assign unused_slot = slot.slot;

endmodule
