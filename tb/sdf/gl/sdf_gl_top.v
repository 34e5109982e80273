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
  // release 1.1: live flags after the event filters, comb outputs, decode errors
  wire [7:0] evf_hi;
  wire [7:0] evf_lo;
  wire [7:0] comb_valid_q;
  wire [7:0] sup_mderr_q;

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

  assign evf_hi[0] = u_gl.\g_ch[0].u_evf_hi.evf_flag ;
  assign evf_hi[1] = u_gl.\g_ch[1].u_evf_hi.evf_flag ;
  assign evf_hi[2] = u_gl.\g_ch[2].u_evf_hi.evf_flag ;
  assign evf_hi[3] = u_gl.\g_ch[3].u_evf_hi.evf_flag ;
  assign evf_hi[4] = u_gl.\g_ch[4].u_evf_hi.evf_flag ;
  assign evf_hi[5] = u_gl.\g_ch[5].u_evf_hi.evf_flag ;
  assign evf_hi[6] = u_gl.\g_ch[6].u_evf_hi.evf_flag ;
  assign evf_hi[7] = u_gl.\g_ch[7].u_evf_hi.evf_flag ;
  assign evf_lo[0] = u_gl.\g_ch[0].u_evf_lo.evf_flag ;
  assign evf_lo[1] = u_gl.\g_ch[1].u_evf_lo.evf_flag ;
  assign evf_lo[2] = u_gl.\g_ch[2].u_evf_lo.evf_flag ;
  assign evf_lo[3] = u_gl.\g_ch[3].u_evf_lo.evf_flag ;
  assign evf_lo[4] = u_gl.\g_ch[4].u_evf_lo.evf_flag ;
  assign evf_lo[5] = u_gl.\g_ch[5].u_evf_lo.evf_flag ;
  assign evf_lo[6] = u_gl.\g_ch[6].u_evf_lo.evf_flag ;
  assign evf_lo[7] = u_gl.\g_ch[7].u_evf_lo.evf_flag ;
  assign comb_valid_q[0] = u_gl.\comb_valid_q[0] ;
  assign comb_valid_q[1] = u_gl.\comb_valid_q[1] ;
  assign comb_valid_q[2] = u_gl.\comb_valid_q[2] ;
  assign comb_valid_q[3] = u_gl.\comb_valid_q[3] ;
  assign comb_valid_q[4] = u_gl.\comb_valid_q[4] ;
  assign comb_valid_q[5] = u_gl.\comb_valid_q[5] ;
  assign comb_valid_q[6] = u_gl.\comb_valid_q[6] ;
  assign comb_valid_q[7] = u_gl.\comb_valid_q[7] ;
  assign sup_mderr_q[0] = u_gl.\g_ch[0].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[1] = u_gl.\g_ch[1].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[2] = u_gl.\g_ch[2].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[3] = u_gl.\g_ch[3].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[4] = u_gl.\g_ch[4].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[5] = u_gl.\g_ch[5].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[6] = u_gl.\g_ch[6].u_supervise.sup_mderr_q ;
  assign sup_mderr_q[7] = u_gl.\g_ch[7].u_supervise.sup_mderr_q ;

  // the synchronizer's first stage, probed as u_dut.u_sync.sync_meta_q: a named block
  // stands in for the instance
  generate
    if (1) begin : u_sync
      wire [16:0] sync_meta_q;
      assign sync_meta_q[0]  = u_gl.\u_sync.sync_meta_q[0] ;
      assign sync_meta_q[1]  = u_gl.\u_sync.sync_meta_q[1] ;
      assign sync_meta_q[2]  = u_gl.\u_sync.sync_meta_q[2] ;
      assign sync_meta_q[3]  = u_gl.\u_sync.sync_meta_q[3] ;
      assign sync_meta_q[4]  = u_gl.\u_sync.sync_meta_q[4] ;
      assign sync_meta_q[5]  = u_gl.\u_sync.sync_meta_q[5] ;
      assign sync_meta_q[6]  = u_gl.\u_sync.sync_meta_q[6] ;
      assign sync_meta_q[7]  = u_gl.\u_sync.sync_meta_q[7] ;
      assign sync_meta_q[8]  = u_gl.\u_sync.sync_meta_q[8] ;
      assign sync_meta_q[9]  = u_gl.\u_sync.sync_meta_q[9] ;
      assign sync_meta_q[10] = u_gl.\u_sync.sync_meta_q[10] ;
      assign sync_meta_q[11] = u_gl.\u_sync.sync_meta_q[11] ;
      assign sync_meta_q[12] = u_gl.\u_sync.sync_meta_q[12] ;
      assign sync_meta_q[13] = u_gl.\u_sync.sync_meta_q[13] ;
      assign sync_meta_q[14] = u_gl.\u_sync.sync_meta_q[14] ;
      assign sync_meta_q[15] = u_gl.\u_sync.sync_meta_q[15] ;
      assign sync_meta_q[16] = u_gl.\u_sync.sync_meta_q[16] ;
    end
  endgenerate
endmodule
