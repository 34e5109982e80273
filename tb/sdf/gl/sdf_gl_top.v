// Gate-level stand-in for sdf_top in the top-level bench: the flow's netlist (module renamed
// sdf_gl_netlist when the gate-level build copies it) and, under their RTL names, the
// per-channel flags the bench's monitors probe, taken from the flattened netlist's nets.
`timescale 1ns / 1ps
module sdf_top (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] sdf_mdat,
    input  wire [ 7:0] sdf_mclk_in,
    output wire        sdf_mclk_out,
    input  wire        sdf_sync_in,
    input  wire        PSEL,
    input  wire        PENABLE,
    input  wire        PWRITE,
    input  wire [11:0] PADDR,
    input  wire [31:0] PWDATA,
    input  wire [ 3:0] PSTRB,
    input  wire [ 2:0] PPROT,
    output wire [31:0] PRDATA,
    output wire        PREADY,
    output wire        PSLVERR,
    output wire        sdf_out_valid,
    input  wire        sdf_out_ready,
    output wire [15:0] sdf_out_data,
    output wire [ 2:0] sdf_out_chan,
    output wire [ 2:0] sdf_out_flags,
    output wire        sdf_irq
);
  // probed by the bench as u_dut.<name>[channel]
  wire [7:0] cmp_hi_q;
  wire [7:0] cmp_lo_q;
  wire [7:0] sup_loss_q;
  wire [7:0] sup_stuck_q;
  wire [7:0] fifo_drop_q;

  sdf_gl_netlist u_gl (
      .clk          (clk),
      .rst_n        (rst_n),
      .sdf_mdat     (sdf_mdat),
      .sdf_mclk_in  (sdf_mclk_in),
      .sdf_mclk_out (sdf_mclk_out),
      .sdf_sync_in  (sdf_sync_in),
      .PSEL         (PSEL),
      .PENABLE      (PENABLE),
      .PWRITE       (PWRITE),
      .PADDR        (PADDR),
      .PWDATA       (PWDATA),
      .PSTRB        (PSTRB),
      .PPROT        (PPROT),
      .PRDATA       (PRDATA),
      .PREADY       (PREADY),
      .PSLVERR      (PSLVERR),
      .sdf_out_valid(sdf_out_valid),
      .sdf_out_ready(sdf_out_ready),
      .sdf_out_data (sdf_out_data),
      .sdf_out_chan (sdf_out_chan),
      .sdf_out_flags(sdf_out_flags),
      .sdf_irq      (sdf_irq)
  );

  // flattened names: <generate block>.<instance>.<flop output>, and <wire>[bit] as one name
  assign cmp_hi_q[0] = u_gl.\g_ch[0].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[1] = u_gl.\g_ch[1].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[2] = u_gl.\g_ch[2].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[3] = u_gl.\g_ch[3].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[4] = u_gl.\g_ch[4].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[5] = u_gl.\g_ch[5].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[6] = u_gl.\g_ch[6].u_cmp.cmp_hi_q ;
  assign cmp_hi_q[7] = u_gl.\g_ch[7].u_cmp.cmp_hi_q ;
  assign cmp_lo_q[0] = u_gl.\g_ch[0].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[1] = u_gl.\g_ch[1].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[2] = u_gl.\g_ch[2].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[3] = u_gl.\g_ch[3].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[4] = u_gl.\g_ch[4].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[5] = u_gl.\g_ch[5].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[6] = u_gl.\g_ch[6].u_cmp.cmp_lo_q ;
  assign cmp_lo_q[7] = u_gl.\g_ch[7].u_cmp.cmp_lo_q ;
  assign sup_loss_q[0] = u_gl.\g_ch[0].u_supervise.sup_loss_q ;
  assign sup_loss_q[1] = u_gl.\g_ch[1].u_supervise.sup_loss_q ;
  assign sup_loss_q[2] = u_gl.\g_ch[2].u_supervise.sup_loss_q ;
  assign sup_loss_q[3] = u_gl.\g_ch[3].u_supervise.sup_loss_q ;
  assign sup_loss_q[4] = u_gl.\g_ch[4].u_supervise.sup_loss_q ;
  assign sup_loss_q[5] = u_gl.\g_ch[5].u_supervise.sup_loss_q ;
  assign sup_loss_q[6] = u_gl.\g_ch[6].u_supervise.sup_loss_q ;
  assign sup_loss_q[7] = u_gl.\g_ch[7].u_supervise.sup_loss_q ;
  assign sup_stuck_q[0] = u_gl.\g_ch[0].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[1] = u_gl.\g_ch[1].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[2] = u_gl.\g_ch[2].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[3] = u_gl.\g_ch[3].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[4] = u_gl.\g_ch[4].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[5] = u_gl.\g_ch[5].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[6] = u_gl.\g_ch[6].u_supervise.sup_stuck_q ;
  assign sup_stuck_q[7] = u_gl.\g_ch[7].u_supervise.sup_stuck_q ;
  assign fifo_drop_q[0] = u_gl.\fifo_drop_q[0] ;
  assign fifo_drop_q[1] = u_gl.\fifo_drop_q[1] ;
  assign fifo_drop_q[2] = u_gl.\fifo_drop_q[2] ;
  assign fifo_drop_q[3] = u_gl.\fifo_drop_q[3] ;
  assign fifo_drop_q[4] = u_gl.\fifo_drop_q[4] ;
  assign fifo_drop_q[5] = u_gl.\fifo_drop_q[5] ;
  assign fifo_drop_q[6] = u_gl.\fifo_drop_q[6] ;
  assign fifo_drop_q[7] = u_gl.\fifo_drop_q[7] ;

endmodule
