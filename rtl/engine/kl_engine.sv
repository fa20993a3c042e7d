// Pixel engine: pass 1, pass 2 and their two working buffers
// Pass 1 fills one buffer while pass 2 reads the other. Each buffer has a single port, which pass 1
// owns from the job until the hand-over and pass 2 from then until its release, so the port mux
// only has to pick the writer when pass 1 addresses that buffer. A buffer word holds the corrected
// count in bits [19:0] and the gain code in bits [27:20].
module kl_engine
  import kl_pkg::*;
  import kl_coates_tables_pkg::GAIN_W;
#(
    // Only the bound checker reads ENGINE
    /* verilator lint_off UNUSEDPARAM */
    parameter int ENGINE = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int PILEUP_EN = 1
) (
    input logic           clk,
    input logic           rst_n,
          kl_proc_if.use_ proc,
          kl_job_if.eng   job,
          kl_bank_if.eng  bank,
          kl_cand_if.eng  cand,
          kl_snap_if.eng  snap
);

  localparam int BUFFERS = 2;
  localparam int BUFFER_W = 32;
  localparam int GAIN_LSB = C_W;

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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUFFER_W-1:0] ram_rdata    [BUFFERS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                rd_buffer_q;

  kl_pass1 #(
      .PILEUP_EN(PILEUP_EN)
  ) u_pass1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .proc         (proc),
      .job          (job),
      .bank         (bank),
      .snap         (snap),
      .pass         (u_pass_if),
      .buf_wr_en    (p1_wr_en),
      .buf_wr_buffer(p1_wr_buffer),
      .buf_wr_addr  (p1_wr_addr),
      .buf_wr_data  (p1_wr_data),
      .buf_wr_gain  (p1_wr_gain)
  );

  kl_pass2 u_pass2 (
      .clk  (clk),
      .rst_n(rst_n),
      .proc (proc),
      .pass (u_pass_if),
      .cand (cand)
  );

  // Buffer ports
  assign ram_wdata = BUFFER_W'({p1_wr_gain, p1_wr_data});

  for (genvar index = 0; index < BUFFERS; index++) begin : g_buffer
    logic write;
    logic read;

    assign write           = p1_wr_en && p1_wr_buffer == 1'(index);
    assign read            = u_pass_if.rd_en && u_pass_if.rd_buffer == 1'(index);
    assign ram_en[index]   = write || read;
    assign ram_we[index]   = write;
    assign ram_addr[index] = write ? p1_wr_addr : u_pass_if.rd_addr;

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

  // Pass 2 read data, one cycle after its request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_buffer_q <= 1'b0;
    end else if (u_pass_if.rd_en) begin
      rd_buffer_q <= u_pass_if.rd_buffer;
    end
  end

  assign u_pass_if.rd_data = ram_rdata[rd_buffer_q][C_W-1:0];
  assign u_pass_if.rd_gain = ram_rdata[rd_buffer_q][GAIN_LSB+:GAIN_W];

endmodule
