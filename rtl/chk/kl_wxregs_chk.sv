// Assertions on the register file's APB port and on the weather classifier's store and results.
// The checker is bound once into each unit, with the ports of the other unit tied off.
module kl_wxregs_chk
  import kl_pkg::*;
#(
    parameter int CHECK_APB     = 1,
    parameter int CHECK_WEATHER = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    // APB side
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic          [           11:0] paddr,
    input logic          [           31:0] pwdata,
    input logic          [            3:0] pstrb,
    input logic          [           31:0] prdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq,
    input logic                            enable,
    input kl_param_t                       shadow,
    // Classifier side
    input logic                            cand0_valid,
    input logic          [     LANE_W-1:0] cand0_pixel,
    input logic                            done0_valid,
    input logic                            cand1_valid,
    input logic          [     LANE_W-1:0] cand1_pixel,
    input logic                            done1_valid,
    input logic                            frame_busy,
    input logic          [LANES*CANDS-1:0] entry_valid,
    input logic          [LANES*CANDS-1:0] entry_protect,
    input logic          [LANES*CANDS-1:0] suppress,
    input logic                            pix_valid,
    input logic                            pix_ready,
    input kl_pixel_rec_t                   pix_rec
);

  if (CHECK_APB != 0) begin : g_apb
    logic setup;
    logic starting;
    logic access;
    logic ending;
    logic [11:0] word;
    logic in_drops;
    logic unmapped;
    logic read_only;
    logic illegal;

    assign setup = psel && !penable;
    assign starting = psel && (!penable || !pready);
    assign access = psel && penable;
    assign ending = access && pready;
    assign word = {paddr[11:2], 2'b00};

    // Own decode of the register map
    assign in_drops = (word >= 12'h100) && (word <= 12'h2F0) && (word[4:0] <= 5'h10);
    always_comb begin
      unmapped  = 1'b0;
      read_only = 1'b0;
      illegal   = 1'b0;
      case (word)
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_WINDOW, REG_HOT_CFG, REG_PILEUP_CFG,
        REG_TAPS, REG_FILTER, REG_MIN_HEIGHT, REG_NOISE_MIN, REG_CLASS_CFG, REG_RANGE_CFG,
        REG_SNAP_CFG:
        ;
        REG_STATUS, REG_BUILD, REG_FRAME_COUNT, REG_OVERRUN_COUNT, REG_MISSING_COUNT,
        REG_DUP_COUNT, REG_ID_ERROR_COUNT, REG_FOG_COUNT, REG_RAIN_COUNT, REG_LAST_FRAME:
        read_only = 1'b1;
        REG_FRAME_CFG: illegal = (pwdata[8:0] == 9'd0) || (pwdata[8:0] > 9'd400);
        REG_SHOT_CFG: illegal = (pwdata[20:16] == 5'd0) || (pwdata[20:16] > 5'd16);
        REG_WEATHER_CFG: illegal = (pwdata[20:16] == 5'd0) || (pwdata[20:16] > 5'd16);
        REG_DETECT_CFG: illegal = (pwdata[5:0] == 6'd0) || (pwdata[5:0] > 6'd32);
        default: begin
          unmapped  = !in_drops;
          read_only = in_drops;
        end
      endcase
    end

    // Reset
    a_reset_outputs :
    assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && (prdata == '0) && !irq);

    // Master rules
    a_apb_stable :
    assert property (@(posedge clk) disable iff (!rst_n) setup |=> !psel || (penable && $stable(
        {paddr, pwrite, pwdata, pstrb}
    )));

    // Slave answers
    a_pready_access :
    assert property (@(posedge clk) disable iff (!rst_n) access && $past(rst_n) |-> pready);
    a_pslverr_with_access :
    assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);
    a_error_unmapped :
    assert property (@(posedge clk) disable iff (!rst_n) ending && unmapped |-> pslverr);
    a_error_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        ending && pwrite && (pstrb != 4'hF) |-> pslverr);
    a_error_read_only :
    assert property (@(posedge clk) disable iff (!rst_n) ending && pwrite && read_only |-> pslverr);
    a_error_illegal :
    assert property (@(posedge clk) disable iff (!rst_n) ending && pwrite && illegal |-> pslverr);
    a_write_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(ending && pwrite) |=> $stable(enable) && $stable(shadow));
    a_no_error_read :
    assert property (@(posedge clk) disable iff (!rst_n) ending && $past(
        starting
    ) && !pwrite && !unmapped |-> !pslverr);
    a_no_error_write :
    assert property (@(posedge clk) disable iff (!rst_n) ending && $past(
        starting
    ) && pwrite && !unmapped && (pstrb == 4'hF) && !read_only && !illegal |-> !pslverr);
  end

  if (CHECK_WEATHER != 0) begin : g_weather
    logic [LANE_W-1:0] expect_pixel;
    logic [  LANE_W:0] queue_level;
    logic [  LANE_W:0] queue_next;

    // Engine 1 write queue, as the store drains it: one write per cycle, engine 0 first
    assign queue_next = queue_level + (LANE_W + 1)'(cand1_valid)
        - (LANE_W + 1)'((queue_level != '0) && !cand0_valid);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_pixel <= '0;
        queue_level  <= '0;
      end else begin
        queue_level <= queue_next;
        if (pix_valid && pix_ready) begin
          expect_pixel <= expect_pixel + 1'b1;
        end
      end
    end

    // Candidate ports
    a_engine0_even :
    assert property (@(posedge clk) disable iff (!rst_n) cand0_valid |-> !cand0_pixel[0]);
    a_engine1_odd :
    assert property (@(posedge clk) disable iff (!rst_n) cand1_valid |-> cand1_pixel[0]);
    a_store_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_busy |-> !cand0_valid && !cand1_valid && !done0_valid && !done1_valid);
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_level <= (LANE_W + 1)'(CANDS));

    // Protection
    a_protected_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        (entry_valid & entry_protect & suppress) == '0);

    // Pixel results
    a_pix_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        pix_valid && !pix_ready |=> pix_valid && $stable(
        pix_rec
    ));
    a_pix_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        pix_valid |-> pix_rec.pixel == expect_pixel);
    a_slot_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        pix_valid |-> (pix_rec.echo_count <= 3'(SLOTS)) && (pix_rec.suppressed <= 4'(CANDS))
        && (!pix_rec.overflow || (pix_rec.echo_count == 3'(SLOTS))));

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_slot_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
          pix_valid |-> pix_rec.slots[slot].valid == (3'(slot) < pix_rec.echo_count));
      a_slot_empty_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          pix_valid && !pix_rec.slots[slot].valid |-> pix_rec.slots[slot] == '0);
      if (slot > 0) begin : g_order
        a_slot_range_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            pix_valid && pix_rec.slots[slot].valid
            |-> pix_rec.slots[slot-1].range <= pix_rec.slots[slot].range);
      end
    end
  end

endmodule
