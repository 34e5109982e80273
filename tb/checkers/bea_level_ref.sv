// Reference of the level stage (band-energy alarm specification, sections 5.3, 5.4 and 7)
// for the level proof and its concurrent twin: compares at l1, the level table at D, BEN 0
// and EN 0 holding ACT and RUN at 0, the decision strobe, the pins as the OR of the bands.
module bea_level_ref (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          avg_out_valid_q,
    input  logic [   2:0] avg_out_chan_q,
    input  logic          avg_out_bad_q,
    input  logic [ 287:0] avg_out_avg_q,
    input  logic [   7:0] regs_en,
    input  logic [2047:0] mem_band_cfg,
    input  logic [ 511:0] mem_warn_row,
    input  logic [ 511:0] mem_alarm_row,
    output logic          r_valid_l1,
    output logic [   2:0] r_chan_l1,
    output logic          r_bad_l1,
    output logic [   7:0] r_wset_l1,
    output logic [   7:0] r_wclr_l1,
    output logic [   7:0] r_aset_l1,
    output logic [   7:0] r_aclr_l1,
    output logic [  63:0] r_wact,
    output logic [  63:0] r_aact,
    output logic [ 255:0] r_wrun,
    output logic [ 255:0] r_arun,
    output logic          r_dec_valid,
    output logic [   2:0] r_dec_chan,
    output logic          r_dec_bad,
    output logic [   7:0] r_pin_warn,
    output logic [   7:0] r_pin_alarm
);

  always @(posedge clk or negedge rst_n) begin
    integer b;
    integer i;
    logic [35:0] v;
    logic [3:0] nset;
    logic [3:0] nclr;
    if (!rst_n) begin
      r_valid_l1 <= 1'b0;
      r_chan_l1 <= 3'd0;
      r_bad_l1 <= 1'b0;
      r_wset_l1 <= 8'd0;
      r_wclr_l1 <= 8'd0;
      r_aset_l1 <= 8'd0;
      r_aclr_l1 <= 8'd0;
      r_wact <= 64'd0;
      r_aact <= 64'd0;
      r_wrun <= 256'd0;
      r_arun <= 256'd0;
      r_dec_valid <= 1'b0;
      r_dec_chan <= 3'd0;
      r_dec_bad <= 1'b0;
    end else begin
      // l1: threshold compares of the average in view
      r_valid_l1 <= avg_out_valid_q;
      r_chan_l1  <= avg_out_chan_q;
      r_bad_l1   <= avg_out_bad_q;
      for (b = 0; b < 8; b = b + 1) begin
        v = avg_out_avg_q[36*b+:36];
        r_wset_l1[b] <= v >= {mem_warn_row[64*b+:32], 4'd0};
        r_wclr_l1[b] <= v < {mem_warn_row[64*b+32+:32], 4'd0};
        r_aset_l1[b] <= v >= {mem_alarm_row[64*b+:32], 4'd0};
        r_aclr_l1[b] <= v < {mem_alarm_row[64*b+32+:32], 4'd0};
      end
      // D: the level table
      r_dec_valid <= r_valid_l1;
      r_dec_chan  <= r_chan_l1;
      r_dec_bad   <= r_bad_l1;
      for (i = 0; i < 64; i = i + 1) begin
        if (!regs_en[i/8] || !mem_band_cfg[32*i+10]) begin
          r_wact[i] <= 1'b0;
          r_aact[i] <= 1'b0;
          r_wrun[4*i+:4] <= 4'd0;
          r_arun[4*i+:4] <= 4'd0;
        end else if (r_valid_l1 && !r_bad_l1 && r_chan_l1 == i / 8) begin
          // warning
          nset = mem_band_cfg[32*i+16+:4];
          nclr = mem_band_cfg[32*i+20+:4];
          if (!r_wact[i]) begin
            if (!r_wset_l1[i%8]) r_wrun[4*i+:4] <= 4'd0;
            else if ({1'b0, r_wrun[4*i+:4]} + 5'd1 >= {1'b0, nset}) begin
              r_wact[i] <= 1'b1;
              r_wrun[4*i+:4] <= 4'd0;
            end else r_wrun[4*i+:4] <= r_wrun[4*i+:4] + 4'd1;
          end else begin
            if (!r_wclr_l1[i%8]) r_wrun[4*i+:4] <= 4'd0;
            else if ({1'b0, r_wrun[4*i+:4]} + 5'd1 >= {1'b0, nclr}) begin
              r_wact[i] <= 1'b0;
              r_wrun[4*i+:4] <= 4'd0;
            end else r_wrun[4*i+:4] <= r_wrun[4*i+:4] + 4'd1;
          end
          // alarm
          nset = mem_band_cfg[32*i+24+:4];
          nclr = mem_band_cfg[32*i+28+:4];
          if (!r_aact[i]) begin
            if (!r_aset_l1[i%8]) r_arun[4*i+:4] <= 4'd0;
            else if ({1'b0, r_arun[4*i+:4]} + 5'd1 >= {1'b0, nset}) begin
              r_aact[i] <= 1'b1;
              r_arun[4*i+:4] <= 4'd0;
            end else r_arun[4*i+:4] <= r_arun[4*i+:4] + 4'd1;
          end else begin
            if (!r_aclr_l1[i%8]) r_arun[4*i+:4] <= 4'd0;
            else if ({1'b0, r_arun[4*i+:4]} + 5'd1 >= {1'b0, nclr}) begin
              r_aact[i] <= 1'b0;
              r_arun[4*i+:4] <= 4'd0;
            end else r_arun[4*i+:4] <= r_arun[4*i+:4] + 4'd1;
          end
        end
      end
    end
  end

  always_comb begin
    integer c;
    for (c = 0; c < 8; c = c + 1) begin
      r_pin_warn[c]  = |r_wact[8*c+:8];
      r_pin_alarm[c] = |r_aact[8*c+:8];
    end
  end

endmodule
