// Assertions of the shot scheduler at its ports and on its credits, bound into kl_sched
module kl_sched_chk
  import kl_sc_pkg::*;
#(
    parameter int COUNTERS = 11
) (
    input logic                                      clk,
    input logic                                      rst_n,
    // Ports
    input logic                                      psel_i,
    input logic                                      penable_i,
    input logic                                      pwrite_i,
    input logic        [SC_ADDR_W-1:0]               paddr_i,
    input logic        [SC_DATA_W-1:0]               pwdata_i,
    input logic        [          3:0]               pstrb_i,
    input logic        [SC_DATA_W-1:0]               prdata_o,
    input logic                                      pready_o,
    input logic                                      pslverr_o,
    input logic                                      irq_o,
    input logic                                      shot_strobe_o,
    input logic        [     ID_W-1:0]               shot_id_o,
    input logic                                      fire_o,
    input logic                                      laser_arm_o,
    // Register file
    input logic        [    IRQ_W-1:0]               irq_status,
    input logic        [    IRQ_W-1:0]               irq_enable,
    input logic        [ COUNTERS-1:0][SC_CNT_W-1:0] count,
    input logic                                      fault_enter,
    input logic                                      lock_enter,
    input logic                                      stat_strobe,
    input logic                                      stat_fired,
    input logic                                      stat_denied,
    input logic                                      stat_late,
    input logic                                      stat_spacing,
    input logic                                      stat_missed,
    input logic                                      stat_fill,
    input logic                                      stat_emission,
    input logic                                      stat_missing,
    input logic                                      stat_unexpected,
    input logic                                      stat_log_push,
    input logic                                      stat_log_overflow,
    // Governor
    input logic                                      slot_fired,
    input logic                                      slot_unexpected,
    input logic        [ REGION_W-1:0]               slot_region,
    input logic        [ REGION_W-1:0]               slot_region_other,
    input logic                                      slot_two_regions,
    input logic                                      load,
    input logic signed [ CREDIT_W-1:0]               region_credit    [REGIONS],
    input logic signed [ CREDIT_W-1:0]               global_credit,
    input logic        [ ENERGY_W-1:0]               region_cap,
    input logic        [ ENERGY_W-1:0]               global_cap,
    input logic        [  PULSE_W-1:0]               pulse_energy
);
  localparam int COUNT_STROBE = 0;
  localparam int COUNT_FIRED = 1;
  localparam int COUNT_DENIED = 2;
  localparam int COUNT_LATE = 3;
  localparam int COUNT_SPACING = 4;
  localparam int COUNT_MISSED = 5;
  localparam int COUNT_FILL = 6;
  localparam int COUNT_EMIT = 7;
  localparam int COUNT_MISSING = 8;
  localparam int COUNT_UNEXPECTED = 9;
  localparam int COUNT_LOG_OVERFLOW = 10;
  localparam int WIDE_W = CREDIT_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // APB phases and the written offset
  logic                 setup;
  logic                 access;
  logic                 done;
  logic [SC_ADDR_W-1:0] offset;
  logic                 unmapped;
  logic                 read_only;
  logic                 credit_word;
  logic [SC_DATA_W-1:0] used_bits;
  logic                 status_write;
  logic                 clear_write;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign done = access && pready_o;
  assign offset = {paddr_i[SC_ADDR_W-1:2], 2'b00};
  assign status_write = done && pwrite_i && !pslverr_o && (offset == SC_IRQ_STATUS);
  assign clear_write = done && pwrite_i && !pslverr_o && (offset == SC_CTRL)
      && pwdata_i[CTRL_STAT_CLEAR];

  // Own reading of the register map, with the bits each register may return
  always_comb begin
    unmapped    = 1'b0;
    read_only   = 1'b1;
    credit_word = 1'b0;
    used_bits   = '0;
    if (offset >= 12'h800 && offset < 12'hC00) begin
      read_only = 1'b0;
      used_bits = offset[2] ? 32'h00FF_FFFF : '1;
    end else if (offset >= 12'h100 && offset < 12'h200) begin
      credit_word = 1'b1;
      used_bits   = '1;
    end else if (offset >= 12'h080 && offset <= 12'h0A8) begin
      used_bits = 32'h0000_FFFF;
    end else if (offset >= 12'h040 && offset <= 12'h068) begin
      read_only = 1'b0;
      unique case (offset)
        12'h040, 12'h044, 12'h050: used_bits = 32'h0000_FFFF;
        12'h048: used_bits = 32'h0000_01FF;
        12'h04C: used_bits = 32'h0FFF_0FFF;
        12'h068: used_bits = 32'h0000_0FFF;
        default: used_bits = 32'h00FF_FFFF;
      endcase
    end else begin
      unique case (offset)
        12'h000: begin
          read_only = 1'b0;
          used_bits = 32'h0000_0001;
        end
        12'h004: used_bits = 32'hFFFF_1F3F;
        12'h008, 12'h00C: begin
          read_only = 1'b0;
          used_bits = 32'h0000_01FF;
        end
        12'h010: used_bits = 32'h0000_003F;
        12'h014, 12'h018: used_bits = 32'h07FF_FFFF;
        12'h01C: used_bits = 32'h0000_FFFF;
        12'h020, 12'h024, 12'h028, 12'h02C, 12'h030: begin
          read_only = 1'b0;
          used_bits = 32'h07FF_FFFF;
        end
        12'h034: begin
          read_only = 1'b0;
          used_bits = 32'h00FF_FFFF;
        end
        12'h0C0, 12'h0C8: used_bits = '1;
        12'h0C4: used_bits = 32'h80FF_FFFF;
        12'h0E0: begin
          credit_word = 1'b1;
          used_bits   = '1;
        end
        default: unmapped = 1'b1;
      endcase
    end
  end

  // Reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !pready_o && !pslverr_o && (prdata_o == '0) && !irq_o
      && !shot_strobe_o && (shot_id_o == '0) && !fire_o && !laser_arm_o);

  // Master rules
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !psel_i || (penable_i && $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i}
  )));

  // Slave answers
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(rst_n) |-> pready_o);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr_o |-> access && pready_o);
  a_prdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prdata_o != '0) |-> access && !pwrite_i && !pslverr_o);
  a_error_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) done && unmapped |-> pslverr_o);
  a_error_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite_i && (pstrb_i != 4'hF) |-> pslverr_o);
  a_error_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) done && pwrite_i && read_only |-> pslverr_o);
  a_no_error_read :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite_i && !unmapped |-> !pslverr_o);
  a_no_error_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && pwrite_i && !unmapped && !read_only && (pstrb_i == 4'hF) |-> !pslverr_o);
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite_i && !pslverr_o |-> (prdata_o & ~used_bits) == '0);
  a_credit_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !pwrite_i && !pslverr_o && credit_word
      |-> (prdata_o[SC_DATA_W-1:CREDIT_W-1] == '0) || (prdata_o[SC_DATA_W-1:CREDIT_W-1] == '1));

  // Interrupt level after every edge
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq_o == ((irq_status & irq_enable) != '0));

  // Own interrupt events, in the order of the counters
  logic [COUNTERS-1:0] count_add;
  logic [   IRQ_W-1:0] irq_event;
  logic                count_reach;

  always_comb begin
    count_add                     = '0;
    count_add[COUNT_STROBE]       = stat_strobe;
    count_add[COUNT_FIRED]        = stat_fired;
    count_add[COUNT_DENIED]       = stat_denied;
    count_add[COUNT_LATE]         = stat_late;
    count_add[COUNT_SPACING]      = stat_spacing;
    count_add[COUNT_MISSED]       = stat_missed;
    count_add[COUNT_FILL]         = stat_fill;
    count_add[COUNT_EMIT]         = stat_emission;
    count_add[COUNT_MISSING]      = stat_missing;
    count_add[COUNT_UNEXPECTED]   = stat_unexpected;
    count_add[COUNT_LOG_OVERFLOW] = stat_log_overflow;
  end

  always_comb begin
    count_reach = 1'b0;
    for (int index = 0; index < COUNTERS; index++) begin
      count_reach |= count_add[index] && (count[index] == SC_CNT_MAX - 1'b1);
    end
    irq_event                   = '0;
    irq_event[IRQ_FAULT]        = fault_enter;
    irq_event[IRQ_LOCK]         = lock_enter;
    irq_event[IRQ_MISSING]      = count_add[COUNT_MISSING];
    irq_event[IRQ_UNEXPECTED]   = count_add[COUNT_UNEXPECTED];
    irq_event[IRQ_DENIED]       = count_add[COUNT_DENIED];
    irq_event[IRQ_SKIP]         = count_add[COUNT_LATE] || count_add[COUNT_SPACING];
    irq_event[IRQ_LOG]          = stat_log_push;
    irq_event[IRQ_LOG_OVERFLOW] = count_add[COUNT_LOG_OVERFLOW];
    irq_event[IRQ_SATURATION]   = count_reach && !clear_write;
  end

  for (genvar bit_index = 0; bit_index < IRQ_W; bit_index++) begin : g_irq
    a_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_event[bit_index] |=> irq_status[bit_index]);
    a_rise_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        !irq_status[bit_index] ##1 irq_status[bit_index] |-> $past(
        irq_event[bit_index]
    ));
    a_fall_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_status[bit_index] ##1 !irq_status[bit_index] |-> $past(
        status_write && pwdata_i[bit_index]
    ));
  end

  // Counters step by their event, never wrap, and a clear leaves zero
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_write |=> count[index] == (($past(
        count[index]
    ) == SC_CNT_MAX) ? SC_CNT_MAX : $past(
        count[index]
    ) + SC_CNT_W'($past(
        count_add[index]
    ))));
    a_count_clear :
    assert property (@(posedge clk) disable iff (!rst_n) clear_write |=> count[index] == '0);
  end

  // Credits never above the cap in effect after the edge
  for (genvar index = 0; index < REGIONS; index++) begin : g_cap
    a_region_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        wide_t'(region_credit[index]) <= wide_t'(region_cap));
  end

  a_global_cap :
  assert property (@(posedge clk) disable iff (!rst_n) wide_t'(global_credit) <= wide_t'(global_cap));

  // A fired slot never takes a credit below 0 by itself
  // The charge of an unexpected emission at the same edge is added back before the comparison.
  logic                last_valid_q;
  logic [REGION_W-1:0] last_region_q;
  logic [REGION_W-1:0] last_region_other_q;
  logic                last_two_q;
  logic                fired_q;
  logic [REGION_W-1:0] fired_region_q;
  logic [REGION_W-1:0] fired_region_other_q;
  logic                fired_two_q;
  logic                region_extra_q;
  logic                region_other_extra_q;
  logic                global_extra_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q         <= 1'b0;
      last_region_q        <= '0;
      last_region_other_q  <= '0;
      last_two_q           <= 1'b0;
      fired_q              <= 1'b0;
      fired_region_q       <= '0;
      fired_region_other_q <= '0;
      fired_two_q          <= 1'b0;
      region_extra_q       <= 1'b0;
      region_other_extra_q <= 1'b0;
      global_extra_q       <= 1'b0;
    end else begin
      fired_q <= slot_fired;
      fired_region_q <= slot_region;
      fired_region_other_q <= slot_region_other;
      fired_two_q <= slot_two_regions;
      region_extra_q      <= slot_unexpected && last_valid_q && ((last_region_q == slot_region)
          || (last_two_q && (last_region_other_q == slot_region)));
      region_other_extra_q <= slot_unexpected && last_valid_q
          && ((last_region_q == slot_region_other)
          || (last_two_q && (last_region_other_q == slot_region_other)));
      global_extra_q <= slot_unexpected;
      if (slot_fired) begin
        last_valid_q        <= 1'b1;
        last_region_q       <= slot_region;
        last_region_other_q <= slot_region_other;
        last_two_q          <= slot_two_regions;
      end
    end
  end

  wide_t pulse;
  wide_t region_left;
  wide_t region_other_left;
  wide_t global_left;

  assign pulse = wide_t'(pulse_energy);
  assign region_left = wide_t'(region_credit[fired_region_q]) + (region_extra_q ? pulse : '0);
  assign region_other_left = wide_t'(region_credit[fired_region_other_q])
      + (region_other_extra_q ? pulse : '0);
  assign global_left = wide_t'(global_credit) + (global_extra_q ? pulse : '0);

  a_fired_regions_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_fired && slot_two_regions |-> slot_region != slot_region_other);

  a_fired_region :
  assert property (@(posedge clk) disable iff (!rst_n) fired_q |-> region_left >= 0);
  a_fired_region_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired_q && fired_two_q |-> region_other_left >= 0);

  a_fired_global :
  assert property (@(posedge clk) disable iff (!rst_n) fired_q |-> global_left >= 0);

  // The governor charges a fired slot with the active copy alone
  a_fired_without_load :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fired |-> !load);

  // Shot IDs: 0 for the first strobe after reset, then one step per strobe
  logic            strobe_seen_q;
  logic [ID_W-1:0] last_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_seen_q <= 1'b0;
      last_id_q     <= '0;
    end else if (shot_strobe_o) begin
      strobe_seen_q <= 1'b1;
      last_id_q     <= shot_id_o;
    end
  end

  a_first_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      shot_strobe_o && !strobe_seen_q |-> shot_id_o == '0);
  a_id_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      shot_strobe_o && strobe_seen_q |-> shot_id_o == last_id_q + 1'b1);
  a_quiet_without_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shot_strobe_o |-> (shot_id_o == '0) && !fire_o);

endmodule
