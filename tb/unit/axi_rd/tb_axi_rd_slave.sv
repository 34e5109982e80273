// AXI4 read slave model for the read-master tests: random ARREADY, programmable first-beat
// latency and per-beat waits, per-burst fault injection (RRESP, RID, early or missing RLAST),
// stray R beats with no burst outstanding. A beat with RLAST ends the burst (the slave sends no
// more of it) unless the tail mode sends the rest anyway, which the master sees as stray beats.
// Memory words come from a sparse store, or from a hash of the address where unwritten.
module tb_axi_rd_slave (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] m_axi_araddr,
    input  logic [ 7:0] m_axi_arlen,
    input  logic        m_axi_arvalid,
    output logic        m_axi_arready,
    output logic [31:0] m_axi_rdata,
    output logic [ 1:0] m_axi_rresp,
    output logic [ 3:0] m_axi_rid,
    output logic        m_axi_rlast,
    output logic        m_axi_rvalid,
    input  logic        m_axi_rready,
    // Presented beat: burst sequence number (AR order from reset, STRAY_SEQ for a beat the
    // master must take as stray), beat index, burst length minus one, whether the beat breaks a
    // rule (bus error as the master must see it) and whether it ends the burst (RLAST or the
    // expected count).
    output int          beat_seq,
    output int          beat_index,
    output int          beat_len,
    output logic        beat_bad,
    output logic        beat_end
);
  `include "usp_defs.vh"

  localparam integer RLAST_NORMAL = 0;
  localparam integer RLAST_EARLY = 1;
  localparam integer RLAST_MISSING = 2;
  localparam integer RLAST_EARLY_TAIL = 3;  // early RLAST, then the rest of the burst anyway
  localparam integer STRAY_SEQ = -2;

  typedef struct {
    logic [31:0] addr;
    int          len;
    int          seq;
    int          err_beat;
    logic [1:0]  err_resp;
    int          rid_beat;
    int          rlast_mode;
    int          rlast_beat;
    int          first_lat;
    bit          tail;        // the master has ended this burst; the rest are stray beats
  } burst_t;

  // Timing knobs, set by the testbench at any time.
  int unsigned        arready_pct = 50;
  int unsigned        first_lat_min = 0;
  int unsigned        first_lat_max = 16;
  int unsigned        wait_max = 8;
  int unsigned        long_wait_pct = 3;
  int unsigned        data_salt = 32'h1234_5678;

  // Fault injection for the next accepted AR; cleared when taken.
  bit                 inj_pending = 1'b0;
  int                 inj_err_beat = -1;
  logic        [ 1:0] inj_err_resp = USP_AXI_RESP_SLVERR;
  int                 inj_rid_beat = -1;
  int                 inj_rlast_mode = RLAST_NORMAL;
  int                 inj_rlast_beat = 0;

  // Fault on the beat that reads one address: 0 none, 1 SLVERR, 2 DECERR, 3 RID, 4 RLAST flip.
  int                 fault_kind = 0;
  logic        [31:0] fault_addr = 32'd0;
  // Stray beats to send while no burst is queued (ARREADY is held low meanwhile).
  int                 stray_pending = 0;
  int                 strays_sent = 0;
  bit                 stray_on_bus;
  logic        [31:0] mem_store                          [int unsigned];

  burst_t             burst_queue                        [$];
  int                 ar_count;
  int                 cur_beat;
  int                 wait_cnt;
  bit                 head_started;

  function automatic logic [31:0] read_word(input logic [31:0] addr);
    if (mem_store.exists(addr)) return mem_store[addr];
    return (addr * 32'h9E37_79B1) ^ data_salt ^ {addr[15:0], addr[31:16]};
  endfunction

  function automatic int unsigned rand_wait();
    if ($urandom % 100 < long_wait_pct) return wait_max + 1 + $urandom % 12;
    return $urandom % (wait_max + 1);
  endfunction

  task automatic inject(input int err_beat, input logic [1:0] err_resp, input int rid_beat,
                        input int rlast_mode, input int rlast_beat);
    inj_pending    = 1'b1;
    inj_err_beat   = err_beat;
    inj_err_resp   = err_resp;
    inj_rid_beat   = rid_beat;
    inj_rlast_mode = rlast_mode;
    inj_rlast_beat = rlast_beat;
  endtask

  always @(posedge clk or negedge rst_n) begin
    burst_t       burst;
    logic         last_bit;
    logic         is_last;
    logic   [1:0] resp;
    logic   [3:0] rid;
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rdata   <= 32'(ar_count) ^ data_salt;
      m_axi_rresp   <= 2'd0;
      m_axi_rid     <= 4'd0;
      m_axi_rlast   <= 1'b0;
      beat_seq      <= -1;
      beat_index    <= -1;
      beat_len      <= -1;
      beat_bad      <= 1'b0;
      beat_end      <= 1'b0;
      burst_queue.delete();
      stray_pending = 0;
      stray_on_bus  = 1'b0;
      ar_count      = 0;
      cur_beat      = 0;
      wait_cnt      = 0;
      head_started  = 1'b0;
    end else begin
      // Completed R beat.
      if (m_axi_rvalid && m_axi_rready && stray_on_bus) begin
        stray_on_bus = 1'b0;
        stray_pending--;
        strays_sent++;
        wait_cnt = rand_wait();
        m_axi_rvalid <= 1'b0;
      end else if (m_axi_rvalid && m_axi_rready) begin
        if (cur_beat == burst_queue[0].len ||
            (m_axi_rlast && burst_queue[0].rlast_mode != RLAST_EARLY_TAIL)) begin
          void'(burst_queue.pop_front());
          cur_beat     = 0;
          head_started = 1'b0;
        end else begin
          if (m_axi_rlast) burst_queue[0].tail = 1'b1;
          cur_beat++;
        end
        wait_cnt = rand_wait();
        m_axi_rvalid <= 1'b0;
        m_axi_rdata  <= $urandom;
        m_axi_rresp  <= 2'($urandom);
        m_axi_rid    <= 4'($urandom);
        m_axi_rlast  <= 1'($urandom);
      end
      // Accepted AR.
      if (m_axi_arvalid && m_axi_arready) begin
        burst.addr      = m_axi_araddr;
        burst.len       = int'(m_axi_arlen);
        burst.seq       = ar_count;
        burst.first_lat = first_lat_min + $urandom % (first_lat_max - first_lat_min + 1);
        burst.tail      = 1'b0;
        if (inj_pending) begin
          burst.err_beat   = inj_err_beat;
          burst.err_resp   = inj_err_resp;
          burst.rid_beat   = inj_rid_beat;
          burst.rlast_mode = inj_rlast_mode;
          burst.rlast_beat = inj_rlast_beat;
          inj_pending      = 1'b0;
        end else begin
          burst.err_beat   = -1;
          burst.err_resp   = USP_AXI_RESP_OKAY;
          burst.rid_beat   = -1;
          burst.rlast_mode = RLAST_NORMAL;
          burst.rlast_beat = 0;
        end
        burst_queue.push_back(burst);
        ar_count++;
      end
      m_axi_arready <= (($urandom % 100) < arready_pct) && stray_pending == 0;
      // A stray beat, only while no burst is queued and no AR can be taken.
      if (!(m_axi_rvalid && !m_axi_rready) && burst_queue.size() == 0 && stray_pending > 0 &&
          !stray_on_bus) begin
        if (wait_cnt == 0) begin
          stray_on_bus = 1'b1;
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= $urandom;
          m_axi_rresp  <= 2'($urandom);
          m_axi_rid    <= ($urandom % 3 == 0) ? 4'($urandom) : 4'd0;
          m_axi_rlast  <= 1'($urandom);
          beat_seq     <= STRAY_SEQ;
          beat_index   <= 0;
          beat_len     <= 0;
          beat_bad     <= 1'b0;
          beat_end     <= 1'b0;
        end else begin
          wait_cnt--;
        end
      end
      // Next beat, unless one is still waiting for RREADY.
      if (!(m_axi_rvalid && !m_axi_rready) && !stray_on_bus && burst_queue.size() > 0) begin
        if (!head_started) begin
          head_started = 1'b1;
          wait_cnt     = burst_queue[0].first_lat;
        end
        if (wait_cnt == 0) begin
          burst   = burst_queue[0];
          is_last = (cur_beat == burst.len);
          resp    = (cur_beat == burst.err_beat) ? burst.err_resp : USP_AXI_RESP_OKAY;
          rid     = (cur_beat == burst.rid_beat) ? 4'(1 + $urandom % 15) : 4'd0;
          case (burst.rlast_mode)
            RLAST_EARLY, RLAST_EARLY_TAIL: last_bit = is_last || (cur_beat == burst.rlast_beat);
            RLAST_MISSING: last_bit = 1'b0;
            default: last_bit = is_last;
          endcase
          if (fault_kind != 0 && burst.addr + 32'(4 * cur_beat) == fault_addr) begin
            case (fault_kind)
              1: resp = USP_AXI_RESP_SLVERR;
              2: resp = USP_AXI_RESP_DECERR;
              3: rid = 4'(1 + $urandom % 15);
              default: last_bit = ~is_last;
            endcase
          end
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= read_word(burst.addr + 32'(4 * cur_beat));
          m_axi_rresp  <= resp;
          m_axi_rid    <= rid;
          m_axi_rlast  <= last_bit;
          beat_seq     <= burst.tail ? STRAY_SEQ : burst.seq;
          beat_index   <= cur_beat;
          beat_len     <= burst.len;
          beat_bad     <= (resp != USP_AXI_RESP_OKAY) || (rid != 4'd0) || (last_bit != is_last);
          beat_end     <= !burst.tail && (last_bit || is_last);
        end else begin
          wait_cnt--;
        end
      end
    end
  end

endmodule
