// Ranked candidate list of pass 2
//
// Eight entries kept in order of the key {protected, class rank, peak}, highest first. A new
// candidate is compared with every entry at once and goes in behind all entries whose key is at
// least its own, so candidates that arrive in bin order keep the lower bin first among equal keys.
// The entries behind it move down one place and the last one falls off.
module kl_cand_list
  import kl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    input  kl_cand_t                  in_cand,
    input  logic     [       Y_W-1:0] in_num,
    input  logic                      in_num_negative,
    input  logic     [       Y_W+1:0] in_den,
    input  logic     [CAND_IDX_W-1:0] issue_index,
    output logic     [     BIN_W-1:0] issue_bin,
    output logic     [       Y_W-1:0] issue_num,
    output logic                      issue_num_negative,
    output logic     [       Y_W+1:0] issue_den,
    input  logic     [CAND_IDX_W-1:0] read_index,
    output kl_cand_t                  read_cand,
    output logic     [  CAND_IDX_W:0] count
);
  localparam int KEY_W = 1 + 2 + Y_W;

  typedef struct packed {
    kl_cand_t       cand;
    logic [Y_W-1:0] num;
    logic           num_negative;
    logic [Y_W+1:0] den;
  } entry_t;

  function automatic logic [1:0] class_rank(input kl_class_e cls);
    case (cls)
      CLASS_HARD: return 2'd2;
      CLASS_UNCERTAIN: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [KEY_W-1:0] key_of(input logic protect, input kl_class_e cls,
                                              input logic [Y_W-1:0] peak);
    return {protect, class_rank(cls), peak};
  endfunction

  entry_t entry[CANDS];
  entry_t incoming;
  logic [CANDS-1:0] valid;
  logic [CANDS-1:0] stays;
  logic [KEY_W-1:0] in_key;

  assign incoming = '{cand: in_cand, num: in_num, num_negative: in_num_negative, den: in_den};
  assign in_key   = key_of(in_cand.protect, in_cand.cls, in_cand.peak);

  // Entries that stay ahead of the new candidate
  always_comb begin
    for (int slot = 0; slot < CANDS; slot++) begin
      stays[slot] = valid[slot] &&
          key_of(entry[slot].cand.protect, entry[slot].cand.cls, entry[slot].cand.peak) >= in_key;
    end
  end

  // Insertion
  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (!stays[0]) begin
        entry[0] <= incoming;
      end
      for (int slot = 1; slot < CANDS; slot++) begin
        if (!stays[slot]) begin
          entry[slot] <= stays[slot-1] ? incoming : entry[slot-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
    end else if (in_valid) begin
      valid <= {valid[CANDS-2:0], 1'b1};
    end
  end

  // Read ports for the divider and for the output, and the fill level
  assign issue_bin = entry[issue_index].cand.bin;
  assign issue_num = entry[issue_index].num;
  assign issue_num_negative = entry[issue_index].num_negative;
  assign issue_den = entry[issue_index].den;
  assign read_cand = entry[read_index].cand;

  always_comb begin
    count = '0;
    for (int slot = 0; slot < CANDS; slot++) begin
      count += (CAND_IDX_W + 1)'(valid[slot]);
    end
  end

endmodule
