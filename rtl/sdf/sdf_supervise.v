// Sigma-delta front end supervision of one channel (sigma-delta front end specification,
// section 7): missing-clock timeout from the last capture, the run length of equal bits for
// stuck data, and the Manchester decoder's errors as events. The flags are live; the register
// bank makes them sticky and counts the decode errors.
module sdf_supervise (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        regs_en,
    input  wire [15:0] regs_timeout,
    input  wire [ 7:0] regs_stuck_n,
    input  wire        cap_valid_q,
    input  wire        cap_bit_q,
    input  wire        mdec_err_q,
    output reg         sup_loss_q,
    output reg         sup_stuck_q,
    output reg         sup_mderr_q
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "sdf_defs.vh"
  // verilator lint_on UNUSEDPARAM

  reg                      sup_en_prev_q;  // EN one edge earlier: its rise counts as a capture
  reg  [SDF_TIMEOUT_W-1:0] sup_idle_q;  // edges since the last capture, saturating
  reg  [  SDF_STUCK_W-1:0] sup_run_q;  // equal consecutive bits, saturating; 0: no bit yet
  reg                      sup_last_bit_q;

  wire                     sup_restart;
  wire [SDF_TIMEOUT_W-1:0] sup_idle_next;
  wire [  SDF_STUCK_W-1:0] sup_run_next;

  assign sup_restart = cap_valid_q || !sup_en_prev_q;
  assign sup_idle_next = (&sup_idle_q) ? sup_idle_q : sup_idle_q + 1'b1;
  assign sup_run_next = ((sup_run_q != {SDF_STUCK_W{1'b0}}) && (cap_bit_q == sup_last_bit_q))
      ? ((&sup_run_q) ? sup_run_q : sup_run_q + 1'b1) : {{SDF_STUCK_W - 1{1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_en_prev_q  <= 1'b0;
      sup_idle_q     <= {SDF_TIMEOUT_W{1'b0}};
      sup_loss_q     <= 1'b0;
      sup_run_q      <= {SDF_STUCK_W{1'b0}};
      sup_last_bit_q <= 1'b0;
      sup_stuck_q    <= 1'b0;
      sup_mderr_q    <= 1'b0;
    end else begin
      sup_en_prev_q <= regs_en;
      sup_mderr_q   <= regs_en && mdec_err_q;
      if (!regs_en) begin
        sup_idle_q  <= {SDF_TIMEOUT_W{1'b0}};
        sup_loss_q  <= 1'b0;
        sup_run_q   <= {SDF_STUCK_W{1'b0}};
        sup_stuck_q <= 1'b0;
      end else begin
        if (sup_restart) begin
          sup_idle_q <= {SDF_TIMEOUT_W{1'b0}};
          sup_loss_q <= 1'b0;
        end else begin
          sup_idle_q <= sup_idle_next;
          if ((regs_timeout != {SDF_TIMEOUT_W{1'b0}}) && (sup_idle_next >= regs_timeout)) begin
            sup_loss_q <= 1'b1;
          end
        end
        if (cap_valid_q) begin
          sup_run_q      <= sup_run_next;
          sup_last_bit_q <= cap_bit_q;
          sup_stuck_q    <= (regs_stuck_n != {SDF_STUCK_W{1'b0}}) && (sup_run_next >= regs_stuck_n);
        end
      end
    end
  end

endmodule
