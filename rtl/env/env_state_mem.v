// Envelope demodulator state store (envelope demodulator specification, sections 8.1 and 12.9):
// filter state 128 x 20 with two write ports and one read port, Hilbert delay line 248 x 16
// with two read ports and one write port, all in flops.
module env_state_mem (
    input  wire        clk,
    // filter state
    input  wire [ 6:0] seq_smem_raddr_q,
    output wire [19:0] smem_rd_data,
    input  wire        seq_smem_wr_en,
    input  wire [ 6:0] seq_smem_waddr,
    input  wire [19:0] mac_data_e1,
    input  wire        mac_res_valid_q,
    input  wire        mac_wr_q,
    input  wire [ 6:0] mac_waddr_q,
    input  wire [19:0] mac_res_q,
    // Hilbert delay line
    input  wire [ 7:0] hil_rd_addr_a,
    output wire [15:0] smem_dl_data_a,
    input  wire [ 7:0] hil_rd_addr_b,
    output wire [15:0] smem_dl_data_b,
    input  wire        seq_dl_wr_q,
    input  wire [ 7:0] hil_dl_waddr,
    input  wire [15:0] dem_v
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Data only: the sequencer masks every word older than the channel's run, so no reset.
  reg  [ENV_SMEM_WORDS*ENV_DW-1:0] smem_state_q;
  reg  [ ENV_DL_WORDS*ENV_V_W-1:0] smem_dl_q;

  wire                             smem_wr_b;

  assign smem_wr_b = mac_res_valid_q && mac_wr_q;

  // The two state write ports never address the same word in one cycle (section 8.1).
  integer word;
  always @(posedge clk) begin
    for (word = 0; word < ENV_SMEM_WORDS; word = word + 1) begin
      if (smem_wr_b && (mac_waddr_q == word[ENV_SMEM_AW-1:0])) begin
        smem_state_q[word*ENV_DW+:ENV_DW] <= mac_res_q;
      end else if (seq_smem_wr_en && (seq_smem_waddr == word[ENV_SMEM_AW-1:0])) begin
        smem_state_q[word*ENV_DW+:ENV_DW] <= mac_data_e1;
      end
    end
  end

  integer dl_word;
  always @(posedge clk) begin
    for (dl_word = 0; dl_word < ENV_DL_WORDS; dl_word = dl_word + 1) begin
      if (seq_dl_wr_q && (hil_dl_waddr == dl_word[ENV_DL_AW-1:0])) begin
        smem_dl_q[dl_word*ENV_V_W+:ENV_V_W] <= dem_v;
      end
    end
  end

  assign smem_rd_data = smem_state_q[seq_smem_raddr_q*ENV_DW+:ENV_DW];
  localparam [ENV_DL_AW-1:0] DL_WORDS = ENV_DL_WORDS[ENV_DL_AW-1:0];

  // Indices 248..255 are never written and read 0.
  assign smem_dl_data_a = (hil_rd_addr_a < DL_WORDS) ?
      smem_dl_q[hil_rd_addr_a*ENV_V_W+:ENV_V_W] : {ENV_V_W{1'b0}};
  assign smem_dl_data_b = (hil_rd_addr_b < DL_WORDS) ?
      smem_dl_q[hil_rd_addr_b*ENV_V_W+:ENV_V_W] : {ENV_V_W{1'b0}};

endmodule
