// Energy governor: one signed credit per angular region and one for the whole field. Every edge
// clips each credit to its cap, adds the refill at a tick and takes the charges of a fired slot and
// of an unexpected emission, all with the settings in effect after the edge. The permit for the
// coming edge is judged on the credits as they stand. At most four regions are charged at an edge,
// so the charge adders sit on four shared ports rather than in every region.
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
  localparam int PORTS = 4;
  localparam int PORT_SLOT = 0;
  localparam int PORT_SLOT_NEXT = 1;
  localparam int PORT_LAST = 2;
  localparam int PORT_LAST_NEXT = 3;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;

  // Clipped and refilled credit before any charge
  typedef enum logic [1:0] {
    BASE_KEEP = 2'd0,
    BASE_CAP  = 2'd1,
    BASE_SUM  = 2'd2
  } base_e;

  function automatic wide_t widen(input credit_t credit);
    return wide_t'(credit);
  endfunction

  function automatic credit_t saturate(input wide_t value);
    return (value < widen(CREDIT_MIN)) ? CREDIT_MIN : credit_t'(value);
  endfunction

  // Clip to the cap, then refill at a tick: min(min(C, CAP) + R, CAP) is min(C + R, CAP)
  function automatic base_e choose_base(input wide_t current, input wide_t cap, input wide_t refill,
                                        input logic tick);
    wide_t over_sum;
    base_e choice;
    over_sum = current + refill + ~cap;  // C + R - CAP - 1, so C + R > CAP when not negative
    if (tick) begin
      choice = over_sum[WIDE_W-1] ? BASE_SUM : BASE_CAP;
    end else begin
      choice = (current > cap) ? BASE_CAP : BASE_KEEP;
    end
    return choice;
  endfunction

  // The three bases less one charge amount, added side by side and picked late
  function automatic credit_t charge(input wide_t current, input wide_t cap, input wide_t refill,
                                     input base_e choice, input wide_t amount);
    wide_t keep_less;
    wide_t cap_less;
    wide_t sum_less;
    wide_t value;
    keep_less = current - amount;
    cap_less  = cap - amount;
    sum_less  = current + refill - amount;
    unique case (choice)
      BASE_CAP: value = cap_less;
      BASE_SUM: value = sum_less;
      default:  value = keep_less;
    endcase
    return saturate(value);
  endfunction

  // Settings in effect after the coming edge
  wide_t pulse;
  wide_t pulse_twice;
  wide_t region_cap;
  wide_t region_refill;
  wide_t global_cap;
  wide_t global_refill;

  assign pulse = wide_t'(cfg.active_d.pulse_energy);
  assign pulse_twice = pulse <<< 1;
  assign region_cap = wide_t'(cfg.active_d.region_cap);
  assign region_refill = wide_t'(cfg.active_d.region_refill);
  assign global_cap = wide_t'(cfg.active_d.global_cap);
  assign global_refill = wide_t'(cfg.active_d.global_refill);

  // Refill ticks
  // The last count before a tick is kept as a register, from the period that will be in effect.
  logic [REFILL_PERIOD_W-1:0] tick_count_q;
  logic [REFILL_PERIOD_W-1:0] tick_last_q;
  logic [REFILL_PERIOD_W-1:0] tick_last_d;
  logic                       tick;

  assign tick = tick_count_q >= tick_last_q;
  assign tick_last_d = (cfg.active_d.refill_period == '0) ? '0 : cfg.active_d.refill_period - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_last_q  <= REFILL_PERIOD_RESET - 1'b1;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      tick_last_q  <= tick_last_d;
    end
  end

  // Last fired strobe, for the charge of an unexpected emission
  logic                last_valid_q;
  logic [REGION_W-1:0] last_region_q;
  logic [REGION_W-1:0] last_region_next_q;
  logic                last_two_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q       <= 1'b0;
      last_region_q      <= '0;
      last_region_next_q <= '0;
      last_two_q         <= 1'b0;
    end else if (slot.fired) begin
      last_valid_q       <= 1'b1;
      last_region_q      <= slot.region;
      last_region_next_q <= slot.region_next;
      last_two_q         <= slot.two_regions;
    end
  end

  // Credits
  credit_t credit_q[REGIONS];
  credit_t global_q;

  // Permit, on the credits before the edge against cap and pulse after it
  logic caps_hold;
  logic region_holds;
  logic region_next_holds;
  logic global_holds;

  assign caps_hold = (region_cap >= pulse) && (global_cap >= pulse);
  assign region_holds = widen(credit_q[slot.region]) >= pulse;
  assign region_next_holds = !slot.two_regions || (widen(credit_q[slot.region_next]) >= pulse);
  assign global_holds = widen(global_q) >= pulse;
  assign slot.permit = caps_hold && region_holds && region_next_holds && global_holds;

  // Base of every region
  base_e   base_choice[REGIONS];
  credit_t base_value [REGIONS];

  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      base_choice[region] = choose_base(widen(credit_q[region]), region_cap, region_refill, tick);
      unique case (base_choice[region])
        BASE_CAP: base_value[region] = credit_t'(region_cap);
        BASE_SUM: base_value[region] = credit_t'(widen(credit_q[region]) + region_refill);
        default:  base_value[region] = credit_q[region];
      endcase
    end
  end

  // Charge ports: the slot's regions and the regions of the last fired strobe
  logic    [REGION_W-1:0] port_region[PORTS];
  wide_t                  port_credit[PORTS];
  base_e                  port_choice[PORTS];
  credit_t                port_once  [PORTS];
  credit_t                port_twice [PORTS];

  assign port_region[PORT_SLOT] = slot.region;
  assign port_region[PORT_SLOT_NEXT] = slot.region_next;
  assign port_region[PORT_LAST] = last_region_q;
  assign port_region[PORT_LAST_NEXT] = last_region_next_q;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_credit[port] = widen(credit_q[port_region[port]]);
      port_choice[port] = base_choice[port_region[port]];
      port_once[port] =
          charge(port_credit[port], region_cap, region_refill, port_choice[port], pulse);
      port_twice[port] =
          charge(port_credit[port], region_cap, region_refill, port_choice[port], pulse_twice);
    end
  end

  // Region update
  // A slot charges one port per region, since its two regions differ, and so does an unexpected
  // emission, so a region takes at most two charges.
  logic    unexpected_charge;
  credit_t credit_d [REGIONS];

  assign unexpected_charge = slot.unexpected && last_valid_q;

  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      logic on_slot;
      logic on_slot_next;
      logic on_last;
      logic on_last_next;
      logic slot_hit;
      logic last_hit;
      on_slot = port_region[PORT_SLOT] == REGION_W'(region);
      on_slot_next = slot.two_regions && (port_region[PORT_SLOT_NEXT] == REGION_W'(region));
      on_last = port_region[PORT_LAST] == REGION_W'(region);
      on_last_next = last_two_q && (port_region[PORT_LAST_NEXT] == REGION_W'(region));
      slot_hit = slot.fired && (on_slot || on_slot_next);
      last_hit = unexpected_charge && (on_last || on_last_next);
      if (slot_hit && last_hit) begin
        credit_d[region] = on_slot ? port_twice[PORT_SLOT] : port_twice[PORT_SLOT_NEXT];
      end else if (slot_hit) begin
        credit_d[region] = on_slot ? port_once[PORT_SLOT] : port_once[PORT_SLOT_NEXT];
      end else if (last_hit) begin
        credit_d[region] = on_last ? port_once[PORT_LAST] : port_once[PORT_LAST_NEXT];
      end else begin
        credit_d[region] = base_value[region];
      end
    end
  end

  // Global update
  base_e   global_choice;
  credit_t global_d;

  assign global_choice = choose_base(widen(global_q), global_cap, global_refill, tick);

  always_comb begin
    if (slot.fired && slot.unexpected) begin
      global_d = charge(widen(global_q), global_cap, global_refill, global_choice, pulse_twice);
    end else if (slot.fired || slot.unexpected) begin
      global_d = charge(widen(global_q), global_cap, global_refill, global_choice, pulse);
    end else begin
      unique case (global_choice)
        BASE_CAP: global_d = credit_t'(global_cap);
        BASE_SUM: global_d = credit_t'(widen(global_q) + global_refill);
        default:  global_d = global_q;
      endcase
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
