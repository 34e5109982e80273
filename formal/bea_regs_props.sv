// Formal property wrapper of bea_regs (band-energy alarm specification, section 9.1): one
// wait state (PREADY 1 exactly in the second access cycle); PRDATA and PSLVERR are 0 outside
// that cycle; PSLVERR exactly for an address
// outside the map or misaligned, a write to a read-only register, a locked band or tap
// setting, TAP_CHANS outside 1..8 or a BAND with a debounce count 0 (on the merged word);
// an access with PSLVERR changes no setting and writes nothing downstream; a legal CTRL write
// lands with its strobes. The APB master follows the protocol; everything else is free.
// Twin: tb/checkers/bea_regs_formal_sva.sv.
module bea_regs_props (
    input logic        clk,
    input logic        rst_n,
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [11:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic [ 2:0] PPROT,
    input logic [35:0] mem_apb_rd_data,
    input logic [ 7:0] avg_primed_q,
    input logic [63:0] avg_clr_q,
    input logic [63:0] lvl_warn_q,
    input logic [63:0] lvl_alarm_q,
    input logic [ 7:0] lvl_pin_warn_q,
    input logic [ 7:0] lvl_pin_alarm_q,
    input logic        lvl_dec_valid_q,
    input logic [ 2:0] lvl_dec_chan_q,
    input logic        lvl_dec_bad_q,
    input logic        in_seq_err_q,
    input logic        tap_outside_q,
    input logic        tap_overlap_q,
    input logic        tap_stray_q
);
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;
  logic        regs_mem_wr_en;
  logic [63:0] regs_mem_word_q;
  logic [ 2:0] regs_mem_reg_q;
  logic [31:0] regs_mem_wr_data;
  logic        regs_irq_q;
  logic        regs_maxclr_wr;
  logic [ 2:0] regs_maxclr_chan;
  logic [ 7:0] regs_maxclr_mask;
  logic [ 7:0] regs_en;
  logic [ 7:0] regs_src;
  logic        regs_tap_en;
  logic [25:0] regs_tap_base;
  logic [25:0] regs_tap_stride;
  logic [ 3:0] regs_tap_chans;

  bea_regs u_dut (.*);

  logic past_valid;
  initial past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // ------------------------------------------------------------ APB master (protocol)
  logic        p_setup;
  logic        p_wait;  // the previous cycle was an access cycle without PREADY
  logic [48:0] p_ctl;
  logic [35:0] p_mem;
  always @(posedge clk) begin
    p_setup <= rst_n && PSEL && !PENABLE;
    p_wait  <= rst_n && PSEL && PENABLE && !PREADY;
    p_ctl   <= {PWRITE, PADDR, PWDATA, PSTRB};
    p_mem   <= mem_apb_rd_data;
  end
  always_comb if (!past_valid) assume (!rst_n);
  // a setup phase is followed by its access phase, which holds until PREADY, with the same
  // address, control and data
  always_comb
    assume (!(past_valid && (p_setup || p_wait)) || (PSEL && PENABLE && rst_n &&
            {PWRITE, PADDR, PWDATA, PSTRB} == p_ctl));
  // PENABLE only after a setup phase or a wait cycle
  always_comb assume (!(PSEL && PENABLE) || (past_valid && (p_setup || p_wait)));
  // the word bea_mem shows for the registered select holds through the access phase
  always_comb assume (!(past_valid && p_wait) || mem_apb_rd_data == p_mem);

  // ------------------------------------------------------------ access rules
  logic [31:0] mask;
  logic [31:0] merged;
  logic [31:0] cur;
  logic in_map;
  logic read_only;
  logic locked;
  logic range_bad;
  logic exp_err;
  assign mask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
  assign in_map = PADDR[1:0] == 2'b00 && (PADDR[11] || PADDR <= 12'h024 ||
                                          (PADDR >= 12'h040 && PADDR < 12'h0A0));
  assign read_only = PADDR == 12'h000 || PADDR == 12'h01C || PADDR == 12'h024 ||
      (PADDR >= 12'h060 && PADDR < 12'h080) || (PADDR[11] && PADDR[4:2] >= 3'd5);
  assign locked = (PADDR[11] && regs_en[PADDR[10:8]]) ||
      ((PADDR == 12'h008 || PADDR == 12'h00C || PADDR == 12'h010) && regs_tap_en);
  assign cur = PADDR[11] ? mem_apb_rd_data[31:0] : {28'd0, regs_tap_chans};
  assign merged = (cur & ~mask) | (PWDATA & mask);
  assign range_bad = (PADDR == 12'h010 && (merged[3:0] == 4'd0 || merged[3:0] > 4'd8)) ||
      (PADDR[11] && PADDR[4:2] == 3'd0 && (merged[19:16] == 4'd0 || merged[23:20] == 4'd0 ||
                                           merged[27:24] == 4'd0 || merged[31:28] == 4'd0));
  assign exp_err = !in_map || (PWRITE && (read_only || locked || range_bad));

  logic access;
  logic done;  // the cycle that ends the access phase
  assign access = PSEL && PENABLE;
  assign done   = access && PREADY;

  logic [89:0] settings;
  logic [89:0] prev_settings;
  logic prev_err_access;
  logic prev_ctrl_write;
  logic [31:0] prev_ctrl_merged;
  assign settings = {
    regs_en, regs_src, regs_tap_en, regs_tap_base, regs_tap_stride, regs_tap_chans
  };
  always @(posedge clk) begin
    prev_settings <= settings;
    prev_err_access <= rst_n && done && PSLVERR;
    prev_ctrl_write <= rst_n && done && PWRITE && !PSLVERR && PADDR == 12'h004;
    prev_ctrl_merged <= ({15'd0, regs_tap_en, regs_src, regs_en} & ~mask) | (PWDATA & mask);
  end

  a_pready :
  assert property (@(posedge clk) !rst_n || PREADY == (past_valid && p_wait));
  a_quiet :
  assert property (@(posedge clk) !rst_n || done || (PRDATA == 32'd0 && !PSLVERR));
  a_err :
  assert property (@(posedge clk) !rst_n || !done || PSLVERR == exp_err);
  a_err_data :
  assert property (@(posedge clk) !rst_n || !done || !(PSLVERR || PWRITE) || PRDATA == 32'd0);
  a_err_no_write :
  assert property (@(posedge clk) !rst_n || !(access && PSLVERR) ||
      (!regs_mem_wr_en && !regs_maxclr_wr));
  a_no_early_write :
  assert property (@(posedge clk) !rst_n || done || (!regs_mem_wr_en && !regs_maxclr_wr));
  a_err_no_change :
  assert property (@(posedge clk) !rst_n || !(past_valid && prev_err_access) ||
      settings == prev_settings);
  a_ctrl_write :
  assert property (@(posedge clk) !rst_n || !(past_valid && prev_ctrl_write) ||
      {regs_tap_en, regs_src, regs_en} == prev_ctrl_merged[16:0]);

  // ------------------------------------------------------------ lemmas
  // the transfer registered at the end of setup, and the write judged in the first cycle
  l_held :
  assert property (@(posedge clk) !rst_n || !access ||
      {u_dut.regs_addr_q, u_dut.regs_write_q, u_dut.regs_wdata_q, u_dut.regs_strb_q} ==
      {PADDR[10:2], PWRITE, PWDATA, PSTRB});
  l_go :
  assert property (@(posedge clk) !rst_n || u_dut.regs_wr_go_q == (done && PWRITE && !PSLVERR));
endmodule
