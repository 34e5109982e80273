// Shared part of the lockstep comparator's formal wrappers (included inside each props module):
// the units of lsc_top below the register bank, wired as the lockstep comparator specification,
// sections 2 and 9, describes, at W 6, G 3 (groups of two bits), DELAY 2. The register bank's
// outputs are free inputs under its guarantees: the complement copies are complements, a start
// pulse lasts one cycle and never comes while the self-test runs, and the bit offsets stay
// inside their groups (the bank refuses other writes). The concurrent-SVA twins bind the same
// wiring in Verilator (tb/checkers/lsc_*_formal_sva.sv).
localparam integer W = 6;
localparam integer G = 3;
localparam integer DELAY = 2;
localparam logic [G*16-1:0] GEND = {16'd5, 16'd3, 16'd1};

logic rsync_rst_n;
logic [W-1:0] dly_main;
logic [G-1:0] cmp_mis_a_q;
logic [G-1:0] cmp_eq_b_q;
logic [G-1:0] cmp_dis;
logic err_act_q, err_p_q, err_n_q, err_fatal_q, err_fault_q, err_dis_any, err_mis_st_q;
logic [G-1:0] err_gsticky_q;
logic [G-1:0] err_first_grp_q;
logic [ 31:0] err_first_cyc_q;
logic [ 31:0] err_cnt_q;
logic [W-1:0] st_flip_a;
logic [W-1:0] st_flip_b;
logic st_eval_a_q, st_eval_b_q, st_busy_q, st_done_q;
logic [G-1:0] st_fail_q;
logic [G-1:0] regs_gmask_n;
logic regs_en_n;

assign regs_en_n = ~regs_en;
assign regs_gmask_n = ~regs_gmask;

lsc_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rsync_rst_n(rsync_rst_n)
);
lsc_delay #(
    .W    (W),
    .DELAY(DELAY)
) u_delay (
    .clk    (clk),
    .rst_n  (rsync_rst_n),
    .dly_in (lsc_main),
    .dly_out(dly_main)
);
lsc_cmp #(
    .W        (W),
    .G        (G),
    .GROUP_END(GEND)
) u_cmp (
    .clk        (clk),
    .rst_n      (rsync_rst_n),
    .dly_main   (dly_main),
    .lsc_shadow (lsc_shadow),
    .st_flip_a  (st_flip_a),
    .st_flip_b  (st_flip_b),
    .cmp_mis_a_q(cmp_mis_a_q),
    .cmp_eq_b_q (cmp_eq_b_q),
    .cmp_dis    (cmp_dis)
);
lsc_err #(
    .G(G)
) u_err (
    .clk             (clk),
    .rst_n           (rsync_rst_n),
    .lsc_cmp_en      (lsc_cmp_en),
    .regs_en         (regs_en),
    .regs_en_n       (regs_en_n),
    .regs_gmask      (regs_gmask),
    .regs_gmask_n    (regs_gmask_n),
    .cmp_mis_a_q     (cmp_mis_a_q),
    .cmp_eq_b_q      (cmp_eq_b_q),
    .cmp_dis         (cmp_dis),
    .st_eval_a_q     (st_eval_a_q),
    .st_eval_b_q     (st_eval_b_q),
    .regs_mis_clr    (1'b0),
    .regs_gsticky_clr('0),
    .err_act_q       (err_act_q),
    .err_p_q         (err_p_q),
    .err_n_q         (err_n_q),
    .err_fatal_q     (err_fatal_q),
    .err_fault_q     (err_fault_q),
    .err_cnt_q       (err_cnt_q),
    .err_dis_any     (err_dis_any),
    .err_mis_st_q    (err_mis_st_q),
    .err_gsticky_q   (err_gsticky_q),
    .err_first_grp_q (err_first_grp_q),
    .err_first_cyc_q (err_first_cyc_q)
);
lsc_selftest #(
    .W        (W),
    .G        (G),
    .GROUP_END(GEND)
) u_selftest (
    .clk          (clk),
    .rst_n        (rsync_rst_n),
    .regs_st_start(regs_st_start),
    .regs_st_bit  (regs_st_bit),
    .cmp_mis_a_q  (cmp_mis_a_q),
    .cmp_eq_b_q   (cmp_eq_b_q),
    .cmp_dis      (cmp_dis),
    .err_dis_any  (err_dis_any),
    .st_flip_a    (st_flip_a),
    .st_flip_b    (st_flip_b),
    .st_eval_a_q  (st_eval_a_q),
    .st_eval_b_q  (st_eval_b_q),
    .st_busy_q    (st_busy_q),
    .st_done_q    (st_done_q),
    .st_fail_q    (st_fail_q)
);

// the bench's own delay line of the main vector and the previous start pulse
logic [W-1:0] own_dly_q[0:DELAY-1];
logic start_prev_q;
always @(posedge clk or negedge rsync_rst_n) begin
  if (!rsync_rst_n) begin
    own_dly_q[0] <= '0;
    own_dly_q[1] <= '0;
    start_prev_q <= 1'b0;
  end else begin
    own_dly_q[0] <= lsc_main;
    own_dly_q[1] <= own_dly_q[0];
    start_prev_q <= regs_st_start;
  end
end

// the run starts in reset
logic past_valid;
initial past_valid = 1'b0;
always @(posedge clk) past_valid <= 1'b1;
always @(*) if (!past_valid) assume (!rst_n);

// the register bank's guarantees (clocked: the values of each cycle)
always @(posedge clk) begin
  if (regs_st_start) assume (!st_busy_q && !start_prev_q);
  assume (regs_st_bit[7:1] == 7'd0 && regs_st_bit[15:9] == 7'd0 && regs_st_bit[23:17] == 7'd0);
end

// lemma: the delay line is the bench's
always @(posedge clk) if (rsync_rst_n) assert (dly_main == own_dly_q[DELAY-1]);
