// Assertions on a pixel engine's job, bank and hand-over ports and its working buffers
module kl_engine_chk
  import kl_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         proc_active,
    input logic                         job_valid,
    input logic                         job_ready,
    input logic           [ LANE_W-1:0] job_pixel,
    input logic                         job_bank,
    input logic                         job_last,
    input logic                         job_read_done,
    input logic                         bank_req_valid,
    input logic           [ LANE_W-1:0] bank_req_lane,
    input logic                         bank_req_bank,
    input logic                         pass_valid,
    input logic                         pass_ready,
    input logic                         pass_buffer,
    input logic           [ LANE_W-1:0] pass_pixel,
    input logic                         pass_last,
    input logic           [FLOOR_W-1:0] pass_floor_level,
    input logic           [ SQRT_W-1:0] pass_noise,
    input logic           [    Y_W-1:0] pass_threshold,
    input kl_pixel_info_t               pass_info,
    input logic                         release_valid,
    input logic                         release_buffer,
    input logic                         wr_en,
    input logic                         wr_buffer,
    input logic                         rd_en,
    input logic                         rd_buffer
);

  localparam int BUFFERS = 2;
  localparam int READ_CYCLES_MAX = WORDS * BINS_PER_WORD + 16;
  localparam int READ_COUNT_W = $clog2(READ_CYCLES_MAX + 1);

  logic                    job_take;
  logic                    pass_take;
  logic                    reading_q;
  logic [READ_COUNT_W-1:0] read_cycles_q;
  logic [      LANE_W-1:0] job_pixel_q;
  logic                    job_bank_q;
  logic [     BUFFERS-1:0] pass2_owns_q;
  logic [     BUFFERS-1:0] pass2_owns;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign job_take  = job_valid && job_ready;
  assign pass_take = pass_valid && pass_ready;

  // Outstanding read of the accepted job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q     <= 1'b0;
      read_cycles_q <= '0;
      job_pixel_q   <= '0;
      job_bank_q    <= 1'b0;
    end else begin
      if (job_take) begin
        reading_q     <= 1'b1;
        read_cycles_q <= '0;
        job_pixel_q   <= job_pixel;
        job_bank_q    <= job_bank;
      end else if (job_read_done) begin
        reading_q <= 1'b0;
      end else if (reading_q && read_cycles_q != READ_COUNT_W'(READ_CYCLES_MAX)) begin
        read_cycles_q <= read_cycles_q + 1'b1;
      end
    end
  end

  // Pass 2 owns a buffer from the offer until its release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass2_owns_q <= '0;
    end else begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (pass_take && pass_buffer == 1'(index)) begin
          pass2_owns_q[index] <= 1'b1;
        end else if (release_valid && release_buffer == 1'(index)) begin
          pass2_owns_q[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    pass2_owns = pass2_owns_q;
    if (pass_valid) begin
      pass2_owns[pass_buffer] = 1'b1;
    end
  end

  // Job hand-shake
  job_stable_a :
  assert property (job_valid && !job_ready |=> job_valid && $stable(
      {job_pixel, job_bank, job_last}
  ))
  else $error("job changed before it was taken");

  job_engine_a :
  assert property (job_valid |-> job_pixel[0] == 1'(ENGINE))
  else $error("job for a pixel of the other engine");

  // One read done per job, within the read time
  read_done_once_a :
  assert property (job_read_done |-> reading_q)
  else $error("read done without an outstanding job");

  job_one_read_a :
  assert property (job_take |-> !reading_q)
  else $error("job taken before the previous read was done");

  read_time_a :
  assert property (reading_q |-> read_cycles_q != READ_COUNT_W'(READ_CYCLES_MAX))
  else $error("read done missing %0d cycles after the job", READ_CYCLES_MAX);

  // Bank requests
  bank_active_a :
  assert property (bank_req_valid |-> proc_active)
  else $error("bank request while no bank is draining");

  bank_job_a :
  assert property (bank_req_valid |-> reading_q)
  else $error("bank request without a job");

  bank_lane_a :
  assert property (bank_req_valid |-> bank_req_lane == job_pixel_q && bank_req_bank == job_bank_q)
  else $error("bank request for another lane or bank than the job's");

  // Hand-over to pass 2
  pass_stable_a :
  assert property (pass_valid && !pass_ready |=> pass_valid && $stable(
      {pass_buffer, pass_pixel, pass_last, pass_floor_level, pass_noise, pass_threshold, pass_info}
  ))
  else $error("hand-over changed before it was taken");

  pass_free_a :
  assert property (pass_valid |-> !pass2_owns_q[pass_buffer])
  else $error("hand-over of a buffer that pass 2 still holds");

  release_owned_a :
  assert property (release_valid |-> pass2_owns_q[release_buffer])
  else $error("release of a buffer that pass 2 does not hold");

  // Working buffers
  write_owner_a :
  assert property (wr_en |-> !pass2_owns[wr_buffer])
  else $error("pass 1 wrote buffer %0d while pass 2 owns it", wr_buffer);

  port_conflict_a :
  assert property (wr_en && rd_en |-> wr_buffer != rd_buffer)
  else $error("read and write of buffer %0d in one cycle", wr_buffer);

endmodule
