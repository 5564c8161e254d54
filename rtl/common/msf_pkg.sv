// Miskolc-SF shared definitions

package msf_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned n;               // ports per IM and per OM
    int unsigned k;               // IMs, OMs, and CIM/COM ports
    int unsigned m;               // CIMs and COMs
    int unsigned ibuf_cells;      // ingress cell buffer per port
    int unsigned vomq_depth;      // cells per VOMQ
    int unsigned om_banks;        // OM shared buffer banks
    int unsigned om_bank_rows;    // cells per OM bank
    int unsigned credit_cap_max;  // credited cells outstanding per output
    int unsigned eg_fifo_cells;   // egress FIFO per output
    int unsigned slot_w;          // slot counter width
  } cfg_t;

  localparam cfg_t CFG_64 = '{
    n: 8, k: 8, m: 8,
    ibuf_cells: 1024, vomq_depth: 32,
    om_banks: 16, om_bank_rows: 64,
    credit_cap_max: 128, eg_fifo_cells: 24, slot_w: 10
  };

  localparam cfg_t CFG_16 = '{
    n: 4, k: 4, m: 4,
    ibuf_cells: 1024, vomq_depth: 32,
    om_banks: 8, om_bank_rows: 64,
    credit_cap_max: 128, eg_fifo_cells: 24, slot_w: 10
  };

  localparam cfg_t CFG_PROOF = '{
    n: 2, k: 2, m: 2,
    ibuf_cells: 16, vomq_depth: 4,
    om_banks: 4, om_bank_rows: 4,
    credit_cap_max: 8, eg_fifo_cells: 4, slot_w: 6
  };

  // Fixed field widths, sized for the largest build
  localparam int unsigned PORT_W = 6;  // global port id {module, port}
  localparam int unsigned MOD_W = 3;  // IM, CIM, COM or OM index
  localparam int unsigned SUB_W = 3;  // port within a module
  localparam int unsigned CLS_W = 2;
  localparam int unsigned NUM_CLS = 4;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned SLOT_W_MAX = 10;
  localparam int unsigned Q_W = 5;  // VOMQ occupancy ahead of a granted cell
  localparam int unsigned CTR_W = 12;  // request and credit plane counters
  localparam int unsigned BEAT_DATA_W = 256;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = BEAT_DATA_W / WORD_W;
  localparam int unsigned MAX_PORTS = 64;
  localparam int unsigned MAX_K = 8;

  // SECDED check bits for a data width (extended Hamming)
  function automatic int unsigned secded_chk_w(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned WORD_CHK_W = secded_chk_w(WORD_W);  // 8
  localparam int unsigned WORD_CW_W = WORD_W + WORD_CHK_W;  // 72

  // Pipeline offsets in slots
  // Logical slot T of a cell is the slot in which it crosses IM and CIM.
  localparam int unsigned GRANT_LEAD = 5;  // grant bus in real slot T - 5
  localparam int unsigned ALLOC_AHEAD = 6;  // allocator decides T in real slot T - 6
  localparam int unsigned RPT_AHEAD = 7;  // count report in Y is for logical slot Y + 7
  localparam int unsigned ALLOC_INFLIGHT = 2;  // decisions not yet in a report
  localparam int unsigned DEQ_LAT = 3;  // dequeue request in X, cell beats in X + 3
  localparam int unsigned VOMQ_IN_OFS = 1;  // launch slot T reaches the VOMQ bank in T + 1
  localparam int unsigned VOMQ_OUT_OFS = 3;  // service slot S leaves the bank in S + 3
  localparam int unsigned OM_IN_OFS = 4;  // service slot S reaches the OM in S + 4
  localparam int unsigned LANE_LAT = 2;  // plane message sent in X arrives in X + 2

  // Cycles after reset in which units clear their tables, longest of all
  localparam int unsigned INIT_CYCLES = 2048;

  // Time base
  typedef struct packed {
    logic [SLOT_W_MAX-1:0] slot;
    logic                  ph;  // 0 first cycle of the slot, 1 second
  } tb_t;

  // Schedule of the bufferless stages for slot t (n = k = m)
  function automatic int unsigned frame_of(input int unsigned t, input int unsigned k,
                                           input int unsigned m);
    return (t / k) % m;
  endfunction

  // The frame term differs per IM, so that no permutation keeps one diagonal
  // of central points for a whole frame. The xor needs k and m powers of two.
  function automatic int unsigned im_to_cim(input int unsigned i, input int unsigned s,
                                            input int unsigned t, input int unsigned k,
                                            input int unsigned m);
    return (s + t + (frame_of(t, k, m) ^ i)) % m;
  endfunction

  function automatic int unsigned cim_to_out(input int unsigned i, input int unsigned t,
                                             input int unsigned k);
    return (i + t) % k;
  endfunction

  function automatic int unsigned com_to_om(input int unsigned p, input int unsigned t,
                                            input int unsigned k);
    return (p + k - (t % k)) % k;
  endfunction

  // Slots from VOMQ entry to service when the VOMQ is empty
  function automatic int unsigned vomq_wait(input int unsigned i, input int unsigned j,
                                            input int unsigned k);
    return ((i + k - j + k - 1) % k) + 1;
  endfunction

  // Cell header: routing fields twice, each under its own SECDED
  typedef struct packed {
    logic              vd;   // void: carries no data and no credit
    logic              drp;  // dropped for a header error, credit still returns
    logic [PORT_W-1:0] dst;
    logic [PORT_W-1:0] src;
    logic [CLS_W-1:0]  cls;
  } route_t;

  localparam int unsigned ROUTE_W = $bits(route_t);
  localparam int unsigned ROUTE_CHK_W = secded_chk_w(ROUTE_W);

  typedef struct packed {
    route_t                 r;
    logic [ROUTE_CHK_W-1:0] chk;
  } route_cw_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             err;  // uncorrectable data somewhere on the path
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);
  localparam int unsigned META_CHK_W = secded_chk_w(META_W);

  typedef struct packed {
    meta_t                 m;
    logic [META_CHK_W-1:0] chk;
  } meta_cw_t;

  typedef struct packed {
    route_cw_t ra;
    route_cw_t rb;
    meta_cw_t  mt;
  } hdr_t;

  localparam int unsigned HDR_W = $bits(hdr_t);

  // One 256-bit beat as four SECDED(72,64) words
  typedef logic [WORDS_PER_BEAT-1:0][WORD_CW_W-1:0] beat_t;

  localparam int unsigned BEAT_W = $bits(beat_t);

  // Cell link: one beat per cycle, header valid with the first beat
  typedef struct packed {
    logic  vld;
    logic  sop;
    hdr_t  hdr;
    beat_t beat;
  } link_t;

  // Ingress: VOQ id {destination, class}
  localparam int unsigned VOQ_W = PORT_W + CLS_W;
  localparam int unsigned NUM_VOQ = MAX_PORTS * NUM_CLS;

  typedef struct packed {
    logic             vld;
    logic [VOQ_W-1:0] voq;
  } voq_evt_t;

  typedef enum logic [1:0] {
    DEQ_OK       = 2'd0,
    DEQ_HDR_ERR  = 2'd1,
    DEQ_MISMATCH = 2'd2,
    DEQ_EMPTY    = 2'd3
  } deq_status_e;

  typedef struct packed {
    link_t       lnk;
    deq_status_e status;  // valid with the first beat
  } deq_rsp_t;

  // Occupancy steps into which a held flow may follow its last cell
  localparam int unsigned HOLD_DEPTH = 2;

  // Slot allocator: launchable counts per (OM, class), saturating at 3
  typedef struct packed {
    logic [1:0]               cells;       // credited cells of released flows
    logic [1:0]               flows;       // released flows with a credited cell
    logic [HOLD_DEPTH:1][1:0] step_flows;  // held flows admissible at s cells or more
    logic [1:0]               step_cells;  // credited cells of those at HOLD_DEPTH
  } lcnt_t;

  typedef lcnt_t [MAX_K-1:0][NUM_CLS-1:0] cnt_rpt_t;

  typedef struct packed {
    logic             vld;
    logic [MOD_W-1:0] om;
    logic [CLS_W-1:0] cls;
    logic [Q_W-1:0]   q;
  } grant_t;

  // Vector request and credit plane: one 96-bit word per lane and cycle
  localparam int unsigned PLANE_BODY_W = 88;
  localparam int unsigned PLANE_CHK_W = secded_chk_w(PLANE_BODY_W);  // 8
  localparam int unsigned PLANE_WORD_W = PLANE_BODY_W + PLANE_CHK_W;  // 96
  localparam int unsigned MAX_N = 8;  // outputs per OM in the largest build
  localparam int unsigned DELTA_W = 4;  // increment per counter and field
  localparam int unsigned ABS_VALS = 4;  // counters per absolute field
  localparam int unsigned RGRP_W = 4;  // request word group code
  localparam int unsigned CGRP_W = 3;  // credit word group code
  localparam int unsigned REQ_PAYLOAD_W = 78;
  localparam int unsigned CRD_PAYLOAD_W = 70;

  // Link state carried by every word
  typedef enum logic [1:0] {
    PST_RUN   = 2'd0,
    PST_STOP  = 2'd1,
    PST_CLEAR = 2'd2
  } port_state_e;

  typedef enum logic [1:0] {
    OST_RUN     = 2'd0,
    OST_STOPPED = 2'd1,
    OST_CLEARED = 2'd2
  } om_state_e;

  // Request word group codes
  localparam logic [RGRP_W-1:0] RGRP_NONE = 4'd0;
  localparam logic [RGRP_W-1:0] RGRP_REQ = 4'd1;  // plus the class
  localparam logic [RGRP_W-1:0] RGRP_RET = 4'd5;  // plus the class
  localparam logic [RGRP_W-1:0] RGRP_IUSE = 4'd9;
  localparam logic [RGRP_W-1:0] RGRP_IRET = 4'd10;
  localparam int unsigned RGRP_NUM = 11;  // codes 11 to 15 reserved

  // Credit word group codes
  localparam logic [CGRP_W-1:0] CGRP_NONE = 3'd0;
  localparam logic [CGRP_W-1:0] CGRP_GRANT = 3'd1;  // plus the class
  localparam logic [CGRP_W-1:0] CGRP_PARK = 3'd5;
  localparam int unsigned CGRP_NUM = 6;  // codes 6 and 7 reserved

  typedef logic [MAX_N-1:0][DELTA_W-1:0] delta_vec_t;  // delta d in bits 4d+3 to 4d
  typedef logic [ABS_VALS-1:0][CTR_W-1:0] abs_vals_t;  // value 0 lowest

  typedef struct packed {
    logic [RGRP_W-1:0] grp;
    delta_vec_t        delta;
  } req_inc_t;  // 36 bits

  typedef struct packed {
    logic [RGRP_W-1:0] grp;
    logic              half;  // outputs 4 half to 4 half + 3
    abs_vals_t         val;
  } req_abs_t;  // 53 bits

  typedef struct packed {
    logic [REQ_PAYLOAD_W-2*$bits(req_inc_t)-1:0] zero;
    req_inc_t                                    b;
    req_inc_t                                    a;  // applied first
  } req_inc_pl_t;

  typedef struct packed {
    logic [REQ_PAYLOAD_W-$bits(req_abs_t)-1:0] zero;
    req_abs_t                                  f;
  } req_abs_pl_t;

  typedef struct packed {
    logic                     abs;    // absolute word, else increment word
    logic                     epoch;  // counter generation of the port
    port_state_e              state;
    logic [PORT_W-1:0]        src;    // sending port
    logic [REQ_PAYLOAD_W-1:0] payload;
  } req_wbody_t;

  typedef struct packed {
    logic [CGRP_W-1:0] grp;
    delta_vec_t        delta;
  } crd_inc_t;  // 35 bits

  typedef struct packed {
    logic [CGRP_W-1:0] grp;
    logic              half;
    abs_vals_t         val;
  } crd_abs_t;  // 52 bits

  typedef struct packed {
    crd_inc_t b;
    crd_inc_t a;  // applied first
  } crd_inc_pl_t;

  typedef struct packed {
    logic [CRD_PAYLOAD_W-$bits(crd_abs_t)-1:0] zero;
    crd_abs_t                                  f;
  } crd_abs_pl_t;

  typedef struct packed {
    logic                     abs;
    logic                     epoch;    // port generation as last accepted by the OM
    om_state_e                state;
    logic [PORT_W-1:0]        dst;      // receiving port
    logic [MAX_N-1:0]         starved;  // outputs at the cap with a request waiting
    logic [CRD_PAYLOAD_W-1:0] payload;
  } crd_wbody_t;

  // Check bits are sent inverted, so an all-zero lane is no codeword
  typedef struct packed {
    req_wbody_t             b;
    logic [PLANE_CHK_W-1:0] chk_n;
  } req_word_t;

  typedef struct packed {
    crd_wbody_t             b;
    logic [PLANE_CHK_W-1:0] chk_n;
  } crd_word_t;

  // Output module to credit scheduler, per output and slot
  typedef struct packed {
    logic [3:0] freed;   // credited cells that left the buffer or were dropped
    logic       stop;    // output off the plan with cells queued
    logic       empty;   // arrival-order queue empty
  } om_out_status_t;

  // Egress fill level and drained cells, for credit pacing
  localparam int unsigned EG_LEVEL_W = 6;
  localparam int unsigned EG_PACE_LOW = 4;  // most cells held with credits unpaced

  typedef struct packed {
    logic [EG_LEVEL_W-1:0] level;  // cells held by the egress
    logic                  drain;  // a cell left the port in the cycle before
    logic                  take;   // a cell with a good header came from the OM in the cycle before
    logic [PORT_W-1:0]     src;    // its source port
  } eg_pace_t;

  // Credit scheduler source share counts
  localparam int unsigned SHARE_W = 8;

  // AXI4-Stream sideband
  localparam int unsigned S_TUSER_W = 16;  // [7:0] destination, [10:8] class
  localparam int unsigned M_TUSER_W = 16;  // [5:0] source, [7:6] class, [8] error, [9] gap

  // Register fields seen by the units
  typedef struct packed {
    logic                        fabric_en;
    logic [7:0]                  credit_cap;
    logic [6:0]                  idle_limit;
    logic [15:0]                 idle_ret_time;
    logic [15:0]                 credit_hold_time;
    logic [3:0]                  thresh_shift;
    logic [7:0]                  resync_interval;
    logic [2:0][7:0]             alloc_weight;   // classes 1 to 3
    logic [2:0][7:0]             credit_weight;  // classes 1 to 3
    logic [MAX_PORTS-1:0]        port_en_in;
    logic [MAX_PORTS-1:0]        port_en_out;
  } cfg_regs_t;

  // Statistics events, one slot each
  typedef struct packed {
    logic rx_cell;
    logic bad_dst;
    logic bad_cls;
    logic malformed;
    logic thr_drop;
    logic full_drop;
    logic hdr_drop;
    logic q_mismatch;
    logic ecc_corr;
    logic ecc_uncorr;
    logic void_sent;
    logic plane_err;
    logic fatal;
  } in_ev_t;

  typedef struct packed {
    logic tx_cell;
    logic seq_gap;
    logic seq_repeat;
    logic err_marked;
    logic hdr_drop;
  } eg_ev_t;

  typedef struct packed {
    logic ecc_corr;
    logic ecc_uncorr;
    logic hdr_drop;
  } cp_ev_t;

  typedef struct packed {
    logic [3:0] ecc_corr;
    logic [3:0] ecc_uncorr;
    logic [3:0] hdr_drop;
    logic [3:0] void_drop;
    logic [3:0] q_mismatch;
    logic [3:0] plane_err;
    logic       fatal;
  } om_ev_t;

endpackage
