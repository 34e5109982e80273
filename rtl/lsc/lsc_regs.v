// Lockstep comparator register bank (lockstep comparator specification, section 8): APB4 slave
// without wait states, enable and group mask held twice (as written and complemented),
// self-test control, sticky status with write one to clear, level interrupt; the sticky
// mismatch, group mask and first mismatch are read from the error stage.
module lsc_regs #(
    parameter integer W = 181,
    parameter integer G = 7,
    parameter integer DELAY = 2,
    // field g (16 bits, LSC_GEND_W) is the last bit of group g
    parameter [16*G-1:0] GROUP_END = {16'd180, 16'd161, 16'd155, 16'd154, 16'd96, 16'd95, 16'd57}
) (
    input  wire           clk,
    input  wire           rst_n,
    // APB4 slave
    input  wire           PSEL,
    input  wire           PENABLE,
    input  wire           PWRITE,
    input  wire [   11:0] PADDR,
    input  wire [   31:0] PWDATA,
    input  wire [    3:0] PSTRB,
    // verilator lint_off UNUSEDSIGNAL
    // no protected registers: the protection type does not change any access
    input  wire [    2:0] PPROT,
    // verilator lint_on UNUSEDSIGNAL
    output wire [   31:0] PRDATA,
    output wire           PREADY,
    output wire           PSLVERR,
    // status sources
    input  wire           err_act_q,
    input  wire           err_p_q,
    input  wire           err_n_q,
    input  wire           err_fatal_q,
    input  wire           err_fault_q,
    input  wire [   31:0] err_cnt_q,
    input  wire           err_mis_st_q,
    input  wire [  G-1:0] err_gsticky_q,
    input  wire [  G-1:0] err_first_grp_q,
    input  wire [   31:0] err_first_cyc_q,
    input  wire           st_busy_q,
    input  wire           st_done_q,
    input  wire [  G-1:0] st_fail_q,
    output reg            regs_irq_q,
    // settings
    output reg            regs_en,
    output reg            regs_en_n,
    output reg  [  G-1:0] regs_gmask,
    output reg  [  G-1:0] regs_gmask_n,
    output reg            regs_st_start,
    output reg  [8*G-1:0] regs_st_bit,
    output wire           regs_mis_clr,
    output wire [  G-1:0] regs_gsticky_clr
);
  // verilator lint_off UNUSEDPARAM
  // shared definitions: each unit uses only a subset
  `include "lsc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REGS_DW = LSC_APB_DW;
  localparam [REGS_DW-1:0] REGS_ZERO = {REGS_DW{1'b0}};
  localparam [REGS_DW-1:0] REGS_PARAM_WORD = W + (G << LSC_F_PARAM_G_LSB)
      + (DELAY << LSC_F_PARAM_DELAY_LSB);
  // ST_BIT fields of all 32 possible groups, those of groups >= G zero
  localparam integer REGS_BITS_W = LSC_BIT_W * LSC_G_MAX;

  // ---------------------------------------------------------------- state
  reg  [     REGS_DW-1:0] regs_prdata_q;
  reg                     regs_pslverr_q;
  reg  [LSC_STATUS_W-1:1] regs_status_q;  // FAULT, ST_DONE, ST_FAIL; MISMATCH is err_mis_st_q
  reg  [LSC_STATUS_W-1:0] regs_irq_en_q;

  // ---------------------------------------------------------------- decode
  wire                    regs_setup;
  wire                    regs_access;
  wire [     REGS_DW-1:0] regs_wmask;
  wire                    regs_aligned;
  wire                    regs_hit_id;
  wire                    regs_hit_param;
  wire                    regs_hit_ctrl;
  wire                    regs_hit_gmask;
  wire                    regs_hit_st_ctrl;
  wire                    regs_hit_st_result;
  wire                    regs_hit_status;
  wire                    regs_hit_irq_en;
  wire                    regs_hit_gsticky;
  wire                    regs_hit_first_grp;
  wire                    regs_hit_first_cyc;
  wire                    regs_hit_cycle;
  wire                    regs_hit_state;
  wire                    regs_hit_st_bit;
  wire                    regs_mapped;
  wire [             2:0] regs_bit_idx;  // ST_BIT register 0..7
  wire                    regs_st_busy;
  wire [           G-1:0] regs_bit_bad;
  wire                    regs_err_unmapped;
  wire                    regs_err_read_only;
  wire                    regs_err_st_bit;
  wire                    regs_err;
  wire                    regs_wr;
  // ---------------------------------------------------------------- read and write words
  wire [ REGS_BITS_W-1:0] regs_bits_all;
  wire [     REGS_DW-1:0] regs_bit_word;
  // verilator lint_off UNUSEDSIGNAL
  // fields of groups >= G are not stored
  wire [     REGS_DW-1:0] regs_bit_new;
  // verilator lint_on UNUSEDSIGNAL
  wire [     REGS_DW-1:0] regs_ctrl_w;
  wire [     REGS_DW-1:0] regs_gmask_w;
  wire [     REGS_DW-1:0] regs_st_ctrl_w;
  wire [     REGS_DW-1:0] regs_st_result_w;
  wire [     REGS_DW-1:0] regs_status_w;
  wire [     REGS_DW-1:0] regs_irq_en_w;
  wire [     REGS_DW-1:0] regs_gsticky_w;
  wire [     REGS_DW-1:0] regs_first_grp_w;
  wire [     REGS_DW-1:0] regs_state_w;
  wire [     REGS_DW-1:0] regs_rd_word;
  wire [     REGS_DW-1:0] regs_w1c;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a merged word are not stored
  wire [     REGS_DW-1:0] regs_ctrl_new;
  wire [     REGS_DW-1:0] regs_gmask_new;
  wire [     REGS_DW-1:0] regs_irq_en_new;
  // verilator lint_on UNUSEDSIGNAL
  wire [LSC_STATUS_W-1:1] regs_status_set;
  wire [LSC_STATUS_W-1:0] regs_status_clr;
  wire [LSC_STATUS_W-1:0] regs_status;

  // A transfer is a setup cycle followed by one access cycle (PREADY is always 1).
  assign regs_setup = PSEL && !PENABLE;
  assign regs_access = PSEL && PENABLE;
  assign regs_wmask = {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};

  assign regs_aligned = (PADDR[1:0] == 2'b00);
  assign regs_hit_id = (PADDR == LSC_A_ID);
  assign regs_hit_param = (PADDR == LSC_A_PARAM);
  assign regs_hit_ctrl = (PADDR == LSC_A_CTRL);
  assign regs_hit_gmask = (PADDR == LSC_A_GMASK);
  assign regs_hit_st_ctrl = (PADDR == LSC_A_ST_CTRL);
  assign regs_hit_st_result = (PADDR == LSC_A_ST_RESULT);
  assign regs_hit_status = (PADDR == LSC_A_STATUS);
  assign regs_hit_irq_en = (PADDR == LSC_A_IRQ_EN);
  assign regs_hit_gsticky = (PADDR == LSC_A_GSTICKY);
  assign regs_hit_first_grp = (PADDR == LSC_A_FIRST_GRP);
  assign regs_hit_first_cyc = (PADDR == LSC_A_FIRST_CYC);
  assign regs_hit_cycle = (PADDR == LSC_A_CYCLE);
  assign regs_hit_state = (PADDR == LSC_A_STATE);
  // ST_BIT0 .. ST_BIT7 fill 0x040 .. 0x05F
  assign regs_hit_st_bit = (PADDR[11:5] == LSC_A_ST_BIT0[11:5]);
  assign regs_mapped = regs_hit_id || regs_hit_param || regs_hit_ctrl || regs_hit_gmask
      || regs_hit_st_ctrl || regs_hit_st_result || regs_hit_status || regs_hit_irq_en
      || regs_hit_gsticky || regs_hit_first_grp || regs_hit_first_cyc || regs_hit_cycle
      || regs_hit_state || regs_hit_st_bit;
  assign regs_bit_idx = PADDR[4:2];

  // the start command counts as busy until the sequence has taken it
  assign regs_st_busy = regs_st_start || st_busy_q;

  // ---------------------------------------------------------------- ST_BIT words
  generate
    if (G < LSC_G_MAX) begin : g_bits_pad
      assign regs_bits_all = {{LSC_BIT_W * (LSC_G_MAX - G) {1'b0}}, regs_st_bit};
    end else begin : g_bits_full
      assign regs_bits_all = regs_st_bit;
    end
  endgenerate
  assign regs_bit_word = regs_bits_all[REGS_DW*regs_bit_idx+:REGS_DW];
  assign regs_bit_new  = (regs_bit_word & ~regs_wmask) | (PWDATA & regs_wmask);

  // Range check of the merged word: each field of the addressed register below its group size.
  genvar grp;
  generate
    for (grp = 0; grp < G; grp = grp + 1) begin : g_range
      localparam integer REGS_HI = {16'd0, GROUP_END[LSC_GEND_W*grp+:LSC_GEND_W]};
      localparam integer REGS_LO = (grp == 0) ? 0
          : {16'd0, GROUP_END[LSC_GEND_W*((grp == 0) ? 0 : grp - 1)+:LSC_GEND_W]} + 1;
      localparam integer REGS_SIZE_I = REGS_HI - REGS_LO + 1;
      localparam [LSC_BIT_W:0] REGS_SIZE = REGS_SIZE_I[LSC_BIT_W:0];
      localparam integer REGS_REG_I = grp / LSC_ST_BIT_PER_REG;
      localparam [2:0] REGS_REG = REGS_REG_I[2:0];
      localparam integer REGS_FIELD = LSC_BIT_W * (grp % LSC_ST_BIT_PER_REG);
      assign regs_bit_bad[grp] = (regs_bit_idx == REGS_REG)
          && ({1'b0, regs_bit_new[REGS_FIELD+:LSC_BIT_W]} >= REGS_SIZE);
    end
  endgenerate

  assign regs_err_unmapped = !regs_aligned || !regs_mapped;
  assign regs_err_read_only = PWRITE && (regs_hit_id || regs_hit_param || regs_hit_st_result
      || regs_hit_first_grp || regs_hit_first_cyc || regs_hit_cycle || regs_hit_state);
  assign regs_err_st_bit = PWRITE && regs_hit_st_bit && (regs_st_busy || (|regs_bit_bad));
  assign regs_err = regs_err_unmapped || regs_err_read_only || regs_err_st_bit;

  // A write acts at the edge that ends its access phase, and only without an error.
  assign regs_wr = regs_access && PWRITE && !regs_err;

  // ---------------------------------------------------------------- read words
  assign regs_ctrl_w = {{REGS_DW - 1{1'b0}}, regs_en} << LSC_F_CTRL_EN;
  assign regs_gmask_w = {{REGS_DW - G{1'b0}}, regs_gmask};
  assign regs_st_ctrl_w = {{REGS_DW - 1{1'b0}}, regs_st_busy} << LSC_F_ST_BUSY;
  assign regs_st_result_w = {{REGS_DW - G{1'b0}}, st_fail_q};
  assign regs_status_w = {{REGS_DW - LSC_STATUS_W{1'b0}}, regs_status};
  assign regs_irq_en_w = {{REGS_DW - LSC_STATUS_W{1'b0}}, regs_irq_en_q};
  assign regs_gsticky_w = {{REGS_DW - G{1'b0}}, err_gsticky_q};
  assign regs_first_grp_w = {{REGS_DW - G{1'b0}}, err_first_grp_q};
  assign regs_state_w = ({{REGS_DW - 1{1'b0}}, err_fatal_q} << LSC_F_STATE_FATAL)
      | ({{REGS_DW - 1{1'b0}}, err_act_q} << LSC_F_STATE_ACTIVE)
      | ({{REGS_DW - 1{1'b0}}, regs_st_busy} << LSC_F_STATE_ST_BUSY)
      | ({{REGS_DW - 1{1'b0}}, err_p_q} << LSC_F_STATE_ERR_P)
      | ({{REGS_DW - 1{1'b0}}, err_n_q} << LSC_F_STATE_ERR_N);

  // ST_CTRL.START reads 0.
  assign regs_rd_word = (regs_hit_id ? LSC_ID_VALUE : REGS_ZERO)
      | (regs_hit_param ? REGS_PARAM_WORD : REGS_ZERO)
      | (regs_hit_ctrl ? regs_ctrl_w : REGS_ZERO)
      | (regs_hit_gmask ? regs_gmask_w : REGS_ZERO)
      | (regs_hit_st_ctrl ? regs_st_ctrl_w : REGS_ZERO)
      | (regs_hit_st_result ? regs_st_result_w : REGS_ZERO)
      | (regs_hit_status ? regs_status_w : REGS_ZERO)
      | (regs_hit_irq_en ? regs_irq_en_w : REGS_ZERO)
      | (regs_hit_gsticky ? regs_gsticky_w : REGS_ZERO)
      | (regs_hit_first_grp ? regs_first_grp_w : REGS_ZERO)
      | (regs_hit_first_cyc ? err_first_cyc_q : REGS_ZERO)
      | (regs_hit_cycle ? err_cnt_q : REGS_ZERO)
      | (regs_hit_state ? regs_state_w : REGS_ZERO)
      | (regs_hit_st_bit ? regs_bit_word : REGS_ZERO);

  // Write data: strobed lanes from PWDATA, the others kept; W1C clears the strobed ones.
  assign regs_ctrl_new = (regs_ctrl_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_gmask_new = (regs_gmask_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_irq_en_new = (regs_irq_en_w & ~regs_wmask) | (PWDATA & regs_wmask);
  assign regs_w1c = PWDATA & regs_wmask;

  // ---------------------------------------------------------------- APB response
  // PRDATA and PSLVERR are loaded at the end of the setup phase and cleared at the end of the
  // access phase; writes and errors return zero data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_prdata_q  <= REGS_ZERO;
      regs_pslverr_q <= 1'b0;
    end else begin
      regs_prdata_q  <= (regs_setup && !PWRITE && !regs_err) ? regs_rd_word : REGS_ZERO;
      regs_pslverr_q <= regs_setup && regs_err;
    end
  end

  assign PRDATA  = regs_prdata_q;
  assign PSLVERR = regs_pslverr_q;
  assign PREADY  = 1'b1;

  // ---------------------------------------------------------------- settings
  // CTRL.EN and GMASK are stored twice, the second copy complemented; the error stage checks
  // that they stay complementary.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_en       <= 1'b0;
      regs_en_n     <= 1'b1;
      regs_gmask    <= {G{1'b1}};
      regs_gmask_n  <= {G{1'b0}};
      regs_irq_en_q <= {LSC_STATUS_W{1'b0}};
    end else begin
      if (regs_wr && regs_hit_ctrl) begin
        regs_en   <= regs_ctrl_new[LSC_F_CTRL_EN];
        regs_en_n <= !regs_ctrl_new[LSC_F_CTRL_EN];
      end
      if (regs_wr && regs_hit_gmask) begin
        regs_gmask   <= regs_gmask_new[G-1:0];
        regs_gmask_n <= ~regs_gmask_new[G-1:0];
      end
      if (regs_wr && regs_hit_irq_en) begin
        regs_irq_en_q <= regs_irq_en_new[LSC_STATUS_W-1:0];
      end
    end
  end

  // Self-test start (ignored while busy) and the chosen bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_st_start <= 1'b0;
    end else begin
      regs_st_start <= regs_wr && regs_hit_st_ctrl && regs_w1c[LSC_F_ST_START] && !regs_st_busy;
    end
  end

  generate
    for (grp = 0; grp < G; grp = grp + 1) begin : g_bit
      localparam integer REGS_REG_I = grp / LSC_ST_BIT_PER_REG;
      localparam [2:0] REGS_REG = REGS_REG_I[2:0];
      localparam integer REGS_FIELD = LSC_BIT_W * (grp % LSC_ST_BIT_PER_REG);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_st_bit[LSC_BIT_W*grp+:LSC_BIT_W] <= {LSC_BIT_W{1'b0}};
        end else if (regs_wr && regs_hit_st_bit && (regs_bit_idx == REGS_REG)) begin
          regs_st_bit[LSC_BIT_W*grp+:LSC_BIT_W] <= regs_bit_new[REGS_FIELD+:LSC_BIT_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- status
  assign regs_status = {regs_status_q, err_mis_st_q};
  assign regs_status_set[LSC_F_FAULT] = err_fault_q;
  assign regs_status_set[LSC_F_ST_DONE] = st_done_q;
  assign regs_status_set[LSC_F_ST_FAIL] = st_done_q && (|st_fail_q);
  assign regs_status_clr = (regs_wr && regs_hit_status) ? regs_w1c[LSC_STATUS_W-1:0]
      : {LSC_STATUS_W{1'b0}};
  // W1C of the error stage's sticky bits, acting at the edge that ends the write
  assign regs_mis_clr = regs_status_clr[LSC_F_MISMATCH];
  assign regs_gsticky_clr = (regs_wr && regs_hit_gsticky) ? regs_w1c[G-1:0] : {G{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_status_q <= {LSC_STATUS_W - 1{1'b0}};
      regs_irq_q    <= 1'b0;
    end else begin
      // A status bit that sets in the edge of its clearing write stays set.
      regs_status_q <= (regs_status_q & ~regs_status_clr[LSC_STATUS_W-1:1]) | regs_status_set;
      regs_irq_q <= |(regs_status & regs_irq_en_q);
    end
  end

endmodule
