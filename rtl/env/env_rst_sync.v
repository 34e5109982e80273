// Envelope demodulator reset synchronizer (envelope demodulator specification, section 2):
// asynchronous assert of the active-low reset, release two clock edges later through two flops.
module env_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rsync_rst_n
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "env_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg rsync_meta_q;  // first stage, may go metastable on the release edge
  reg rsync_rst_n_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsync_meta_q  <= 1'b0;
      rsync_rst_n_q <= 1'b0;
    end else begin
      rsync_meta_q  <= 1'b1;
      rsync_rst_n_q <= rsync_meta_q;
    end
  end

  assign rsync_rst_n = rsync_rst_n_q;

endmodule
