// Flat-port wrapper of pass 1 of a pixel engine and its two working buffers, for layout
// The buffers and their port mux repeat those of kl_engine, so that the engine can be laid out as
// its two passes and the buffer macros are placed with pass 1, which writes them.
module kl_pass1_flat
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;
#(
    parameter int PILEUP_EN = 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             proc_active,
    input  logic                             proc_start,
    input  logic                             proc_bank,
    input  logic           [    FRAME_W-1:0] proc_frame,
    input  logic           [     SPAN_W-1:0] proc_span,
    input  logic                             proc_prev_valid,
    input  kl_param_t                        proc_param,
    input  logic                             job_valid,
    input  logic           [     LANE_W-1:0] job_pixel,
    input  logic                             job_bank,
    input  logic                             job_last,
    output logic                             job_ready,
    output logic                             job_read_done,
    output logic                             bank_req_valid,
    output logic           [     LANE_W-1:0] bank_req_lane,
    output logic                             bank_req_bank,
    output logic           [WORD_ADDR_W-1:0] bank_req_word,
    input  logic                             bank_rsp_valid,
    input  logic           [     WORD_W-1:0] bank_rsp_data,
    output logic                             snap_valid,
    output logic           [     LANE_W-1:0] snap_pixel,
    output logic           [WORD_ADDR_W-1:0] snap_word,
    output logic           [     WORD_W-1:0] snap_data,
    output logic                             pass_valid,
    input  logic                             pass_ready,
    output logic           [     LANE_W-1:0] pass_pixel,
    output logic                             pass_buffer,
    output logic                             pass_last,
    output logic           [    FLOOR_W-1:0] pass_floor_level,
    output logic           [     SQRT_W-1:0] pass_noise,
    output logic           [        Y_W-1:0] pass_threshold,
    output kl_pixel_info_t                   pass_info,
    input  logic                             pass_rd_en,
    input  logic                             pass_rd_buffer,
    input  logic           [      BIN_W-1:0] pass_rd_addr,
    output logic           [        C_W-1:0] pass_rd_data,
    output logic           [     GAIN_W-1:0] pass_rd_gain,
    input  logic                             pass_release_valid,
    input  logic                             pass_release_buffer
);

  localparam int BUFFERS = 2;
  localparam int BUFFER_W = 32;
  localparam int GAIN_LSB = C_W;

  kl_proc_if u_proc_if ();
  kl_job_if u_job_if ();
  kl_bank_if u_bank_if ();
  kl_snap_if u_snap_if ();
  kl_pass_if u_pass_if ();

  logic                p1_wr_en;
  logic                p1_wr_buffer;
  logic [   BIN_W-1:0] p1_wr_addr;
  logic [     C_W-1:0] p1_wr_data;
  logic [  GAIN_W-1:0] p1_wr_gain;
  logic [ BUFFERS-1:0] ram_en;
  logic [ BUFFERS-1:0] ram_we;
  logic [   BIN_W-1:0] ram_addr     [BUFFERS];
  logic [BUFFER_W-1:0] ram_wdata;
  logic [BUFFER_W-1:0] ram_rdata    [BUFFERS];
  logic                rd_buffer_q;

  // Inputs
  assign u_proc_if.active         = proc_active;
  assign u_proc_if.start          = proc_start;
  assign u_proc_if.bank           = proc_bank;
  assign u_proc_if.frame          = proc_frame;
  assign u_proc_if.span           = proc_span;
  assign u_proc_if.prev_valid     = proc_prev_valid;
  assign u_proc_if.param          = proc_param;
  assign u_job_if.valid           = job_valid;
  assign u_job_if.pixel           = job_pixel;
  assign u_job_if.bank            = job_bank;
  assign u_job_if.last            = job_last;
  assign u_bank_if.rsp_valid      = bank_rsp_valid;
  assign u_bank_if.rsp_data       = bank_rsp_data;
  assign u_pass_if.ready          = pass_ready;
  assign u_pass_if.rd_en          = pass_rd_en;
  assign u_pass_if.rd_buffer      = pass_rd_buffer;
  assign u_pass_if.rd_addr        = pass_rd_addr;
  assign u_pass_if.release_valid  = pass_release_valid;
  assign u_pass_if.release_buffer = pass_release_buffer;

  // Outputs
  assign job_ready                = u_job_if.ready;
  assign job_read_done            = u_job_if.read_done;
  assign bank_req_valid           = u_bank_if.req_valid;
  assign bank_req_lane            = u_bank_if.req_lane;
  assign bank_req_bank            = u_bank_if.req_bank;
  assign bank_req_word            = u_bank_if.req_word;
  assign snap_valid               = u_snap_if.valid;
  assign snap_pixel               = u_snap_if.pixel;
  assign snap_word                = u_snap_if.word;
  assign snap_data                = u_snap_if.data;
  assign pass_valid               = u_pass_if.valid;
  assign pass_pixel               = u_pass_if.pixel;
  assign pass_buffer              = u_pass_if.buffer;
  assign pass_last                = u_pass_if.last;
  assign pass_floor_level         = u_pass_if.floor_level;
  assign pass_noise               = u_pass_if.noise;
  assign pass_threshold           = u_pass_if.threshold;
  assign pass_info                = u_pass_if.info;

  kl_pass1 #(
      .PILEUP_EN(PILEUP_EN)
  ) u_pass1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .proc         (u_proc_if),
      .job          (u_job_if),
      .bank         (u_bank_if),
      .snap         (u_snap_if),
      .pass         (u_pass_if),
      .buf_wr_en    (p1_wr_en),
      .buf_wr_buffer(p1_wr_buffer),
      .buf_wr_addr  (p1_wr_addr),
      .buf_wr_data  (p1_wr_data),
      .buf_wr_gain  (p1_wr_gain)
  );

  // Working buffers, as in kl_engine
  assign ram_wdata = BUFFER_W'({p1_wr_gain, p1_wr_data});

  for (genvar index = 0; index < BUFFERS; index++) begin : g_buffer
    logic write;
    logic read;

    assign write           = p1_wr_en && p1_wr_buffer == 1'(index);
    assign read            = pass_rd_en && pass_rd_buffer == 1'(index);
    assign ram_en[index]   = write || read;
    assign ram_we[index]   = write;
    assign ram_addr[index] = write ? p1_wr_addr : pass_rd_addr;

    kl_ram_1rw #(
        .DEPTH(BINS),
        .WIDTH(BUFFER_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[index]),
        .we   (ram_we[index]),
        .addr (ram_addr[index]),
        .wdata(ram_wdata),
        .rdata(ram_rdata[index])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_buffer_q <= 1'b0;
    end else if (pass_rd_en) begin
      rd_buffer_q <= pass_rd_buffer;
    end
  end

  assign pass_rd_data = ram_rdata[rd_buffer_q][C_W-1:0];
  assign pass_rd_gain = ram_rdata[rd_buffer_q][GAIN_LSB+:GAIN_W];
endmodule
