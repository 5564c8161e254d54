// Output module testbench

module tb_om;
  import msf_pkg::*;

  localparam cfg_t CFG = CFG_64;
  localparam int unsigned J_IDX = 2;
  localparam int LANES = CFG.m;
  localparam int OUTS = CFG.n;
  localparam int CAP = CFG.credit_cap_max;
  localparam int EG_CELLS = CFG.eg_fifo_cells;
  localparam int EG_ROOM = 4;
  localparam int EARLIEST = 4;
  localparam int READ_TO_EGRESS = 2;
  localparam int REJOIN_LEAD = 4 * CFG.k;
  localparam int STALL_SLOTS = 8;
  localparam int NO_SLOT = -1;
  // Least rows per bank for which every write finds a bank
  localparam int ROWS = (OUTS * CAP - LANES + CFG.om_banks - LANES + 1) / (CFG.om_banks - LANES + 1);

  typedef enum int {
    K_CELL,
    K_VOID,
    K_DROP,
    K_META_BAD,
    K_ROUTE_BAD,
    K_MODULE_BAD
  } kind_e;

  typedef enum int {
    E_NONE,
    E_HDR_SINGLE,
    E_DATA_SINGLE,
    E_DATA_DOUBLE
  } inject_e;

  typedef struct {
    int out;
    int src;
    int cls;
    int seq;
    int arrival;
    int plan;
    int due;  // delivery slot when the output keeps its plan, else NO_SLOT
    bit untimed;  // sent under hostile traffic, delivery slot not checked
    bit err;
  } cell_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tb_t tb;
  link_t [LANES-1:0] in_link;
  link_t [OUTS-1:0] eg;
  logic [OUTS-1:0] eg_rdy;
  om_out_status_t [OUTS-1:0] status;
  om_ev_t ev;

  always #1ns clk = !clk;

  msf_om #(
      .CFG(CFG)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .om_idx_i(MOD_W'(J_IDX)),
      .tb_i    (tb),
      .in_i    (in_link),
      .eg_o    (eg),
      .eg_rdy_i(eg_rdy),
      .status_o(status),
      .ev_o    (ev)
  );

  // ---------------------------------------------------------------------------
  // Lane drivers: header and beats built with the shared encoders

  logic [LANES-1:0] lane_vld;
  route_t [LANES-1:0] lane_route;
  meta_t [LANES-1:0] lane_meta;
  logic [LANES-1:0][1:0][BEAT_DATA_W-1:0] lane_data;
  hdr_t [LANES-1:0] lane_hdr_flip;
  beat_t [LANES-1:0][1:0] lane_beat_flip;
  hdr_t [LANES-1:0] lane_hdr;
  beat_t [LANES-1:0][1:0] lane_beat;
  logic [LANES-1:0][1:0] idle_sop;

  for (genvar a = 0; a < LANES; a++) begin : g_lane
    msf_hdr_enc u_hdr (
        .route_i(lane_route[a]),
        .meta_i (lane_meta[a]),
        .hdr_o  (lane_hdr[a])
    );

    for (genvar b = 0; b < 2; b++) begin : g_beat
      msf_beat_enc u_beat (
          .data_i(lane_data[a][b]),
          .beat_o(lane_beat[a][b])
      );
    end

    assign in_link[a].vld  = lane_vld[a];
    assign in_link[a].sop  = lane_vld[a] ? !tb.ph : idle_sop[a][tb.ph];
    assign in_link[a].hdr  = lane_hdr[a] ^ lane_hdr_flip[a];
    assign in_link[a].beat = lane_beat[a][tb.ph] ^ lane_beat_flip[a][tb.ph];
  end

  // Egress side decoders
  route_t [OUTS-1:0] eg_route;
  meta_t [OUTS-1:0] eg_meta;
  logic [OUTS-1:0] eg_route_ok;
  logic [OUTS-1:0] eg_meta_ok;
  logic [OUTS-1:0] eg_hdr_corr;
  logic [OUTS-1:0][BEAT_DATA_W-1:0] eg_data;
  logic [OUTS-1:0] eg_beat_corr;
  logic [OUTS-1:0] eg_beat_uncorr;

  for (genvar d = 0; d < OUTS; d++) begin : g_out
    msf_hdr_dec u_hdr (
        .hdr_i     (eg[d].hdr),
        .route_o   (eg_route[d]),
        .meta_o    (eg_meta[d]),
        .route_ok_o(eg_route_ok[d]),
        .meta_ok_o (eg_meta_ok[d]),
        .corr_o    (eg_hdr_corr[d])
    );

    // The check reads the corrected data, not the re-encoded beat
    // verilator lint_off PINCONNECTEMPTY
    msf_beat_dec u_beat (
        .beat_i  (eg[d].beat),
        .data_o  (eg_data[d]),
        .beat_o  (),
        .corr_o  (eg_beat_corr[d]),
        .uncorr_o(eg_beat_uncorr[d])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // ---------------------------------------------------------------------------
  // Reference model state

  cell_t mq[OUTS][$];
  int outstanding[OUTS];
  int tokens[OUTS];
  int ahead[OUTS];
  bit planned[OUTS];
  bit release_reset;
  int left_at[OUTS];
  int eg_occ[OUTS];
  bit stall[OUTS];
  bit stop_seen[OUTS];
  bit stop_ever[OUTS];
  bit rejoined[OUTS];
  int written_last[OUTS];
  int stall_run[OUTS];
  bit stall_seen[OUTS];
  int seq_next[OUTS];
  longint freed_model[OUTS];
  longint freed_dut[OUTS];
  longint delivered[OUTS];
  longint timed[OUTS];
  int release_at[$];
  int release_out[$];
  int slot;
  int errors;
  real drain_prob;
  bit credit_on;

  // Expected event totals against the totals seen on ev_o
  longint exp_void, exp_hdr_drop, exp_corr, exp_uncorr;
  longint got_void, got_hdr_drop, got_corr, got_uncorr, got_mismatch;
  bit got_fatal;
  bit exp_fatal;

  function automatic logic [BEAT_DATA_W-1:0] payload(int src, int cls, int seq, int half);
    // verilator no_inline_task
    logic [BEAT_DATA_W-1:0] data;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      logic [63:0] word;
      word = {src[7:0], cls[3:0], seq[19:0], half[1:0], w[1:0], 28'h5a3c0f1};
      word = word ^ (word << 13) ^ {seq[15:0], src[15:0], 32'hc0ffee00};
      data[w*WORD_W+:WORD_W] = word;
    end
    return data;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR slot %0d: %s", slot, msg);
    if (errors > 20) $fatal(1, "tb_om: too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Arrivals of one slot, in lane order

  typedef struct {
    kind_e   kind;
    int      out;
    int      cls;
    inject_e inject;
  } arrival_t;

  arrival_t slot_arrivals[$];

  task automatic clear_lanes();
    lane_vld       = '0;
    lane_route     = '0;
    lane_meta      = '0;
    lane_data      = '0;
    lane_hdr_flip  = '0;
    lane_beat_flip = '0;
    idle_sop       = '0;
  endtask

  function automatic int pick_bit(int width);
    return $urandom_range(width - 1);
  endfunction

  // Place the slot's arrivals on random distinct lanes and update the model
  task automatic launch_slot();
    int lanes[$];
    int order[LANES];
    int count[OUTS];
    clear_lanes();
    for (int a = 0; a < LANES; a++) lanes.push_back(a);
    lanes.shuffle();
    for (int i = 0; i < slot_arrivals.size(); i++) order[i] = lanes[i];
    // Sort the chosen lanes so model order matches lane order
    for (int i = 0; i < slot_arrivals.size(); i++) begin
      for (int j = i + 1; j < slot_arrivals.size(); j++) begin
        if (order[j] < order[i]) begin
          int t;
          t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
      end
    end
    foreach (count[d]) count[d] = 0;
    for (int i = 0; i < slot_arrivals.size(); i++) begin
      arrival_t arr;
      int a;
      int src;
      int seq;
      arr = slot_arrivals[i];
      a = order[i];
      src = $urandom_range(MAX_PORTS - 1);
      seq = seq_next[arr.out]++;
      lane_vld[a] = 1'b1;
      lane_route[a].dst = PORT_W'(J_IDX * OUTS + arr.out);
      lane_route[a].src = PORT_W'(src);
      lane_route[a].cls = CLS_W'(arr.cls);
      lane_meta[a].seq = SEQ_W'(seq);
      lane_data[a][0] = payload(src, arr.cls, seq, 0);
      lane_data[a][1] = payload(src, arr.cls, seq, 1);
      case (arr.kind)
        K_VOID: begin
          lane_route[a].vd = 1'b1;
          exp_void++;
        end
        K_DROP: begin
          lane_route[a].drp = 1'b1;
          freed_model[arr.out]++;
          release_at.push_back(slot + 3);
          release_out.push_back(arr.out);
        end
        K_META_BAD: begin
          lane_hdr_flip[a].mt.m.seq[3:2] = 2'b11;
          exp_hdr_drop++;
          freed_model[arr.out]++;
          release_at.push_back(slot + 3);
          release_out.push_back(arr.out);
        end
        K_ROUTE_BAD: begin
          lane_hdr_flip[a].ra.r.src[1:0] = 2'b11;
          lane_hdr_flip[a].rb.r.src[3:2] = 2'b11;
          exp_hdr_drop++;
          exp_fatal = 1'b1;
        end
        K_MODULE_BAD: begin
          lane_route[a].dst = PORT_W'(((J_IDX + 1) % CFG.k) * OUTS + arr.out);
          exp_hdr_drop++;
          exp_fatal = 1'b1;
        end
        default: begin
          cell_t item;
          item.out = arr.out;
          item.src = src;
          item.cls = arr.cls;
          item.seq = seq;
          item.arrival = slot;
          // The first cell after a return to the plan is planned late
          if (rejoined[arr.out]) begin
            if (ahead[arr.out] < REJOIN_LEAD) ahead[arr.out] = REJOIN_LEAD;
            rejoined[arr.out] = 1'b0;
          end
          item.plan = slot + EARLIEST + ahead[arr.out] + count[arr.out];
          item.due = NO_SLOT;
          item.untimed = (test_mode == M_HOSTILE);
          item.err = 1'b0;
          count[arr.out]++;
          case (arr.inject)
            E_HDR_SINGLE: begin
              lane_hdr_flip[a].ra[pick_bit($bits(route_cw_t))] = 1'b1;
              exp_corr++;
            end
            E_DATA_SINGLE: begin
              lane_beat_flip[a][$urandom_range(1)][$urandom_range(WORDS_PER_BEAT-1)][
                  pick_bit(WORD_CW_W)] = 1'b1;
              exp_corr++;
            end
            E_DATA_DOUBLE: begin
              int w;
              int b;
              b = $urandom_range(1);
              w = $urandom_range(WORDS_PER_BEAT - 1);
              lane_beat_flip[a][b][w][5] = 1'b1;
              lane_beat_flip[a][b][w][40] = 1'b1;
              item.err = 1'b1;
              exp_uncorr++;
            end
            default: ;
          endcase
          mq[arr.out].push_back(item);
        end
      endcase
    end
    foreach (ahead[d]) ahead[d] = (ahead[d] + count[d] > 0) ? ahead[d] + count[d] - 1 : 0;
    foreach (count[d]) written_last[d] = count[d];
    slot_arrivals.delete();

    // Fill idle lanes with noise, since sop and header mean nothing without vld
    for (int a = 0; a < LANES; a++) begin
      if (!lane_vld[a]) begin
        idle_sop[a] = 2'($urandom_range(3));
        lane_hdr_flip[a] = hdr_t'({$urandom(), $urandom(), $urandom()});
      end
    end
  endtask

  // A credited arrival for an output, if it holds a token
  function automatic bit take_token(int out);
    if (tokens[out] == 0) return 1'b0;
    tokens[out]--;
    return 1'b1;
  endfunction

  function automatic void add_cell(int out, inject_e inject = E_NONE, kind_e kind = K_CELL);
    arrival_t arr;
    arr.kind = kind;
    arr.out = out;
    arr.cls = $urandom_range(NUM_CLS - 1);
    arr.inject = inject;
    slot_arrivals.push_back(arr);
  endfunction

  // ---------------------------------------------------------------------------
  // Egress and credit models, once per slot

  task automatic start_of_slot();
    // Status and events of the previous slot
    for (int d = 0; d < OUTS; d++) begin
      freed_dut[d] += status[d].freed;
      if (stop_seen[d] && !status[d].stop) begin
        rejoined[d] = written_last[d] == 0 && stall_seen[d];
        stall_seen[d] = 1'b0;
      end
      stop_seen[d] = status[d].stop;
      if (status[d].stop) stop_ever[d] = 1'b1;
      if (status[d].stop && status[d].empty) fail($sformatf("output %0d stopped and empty", d));
    end
    got_void += ev.void_drop;
    got_hdr_drop += ev.hdr_drop;
    got_corr += ev.ecc_corr;
    got_uncorr += ev.ecc_uncorr;
    got_mismatch += ev.q_mismatch;
    if (ev.fatal) got_fatal = 1'b1;

    // Credits of dropped cells come back
    for (int i = release_at.size() - 1; i >= 0; i--) begin
      if (release_at[i] <= slot) begin
        outstanding[release_out[i]]--;
        release_at.delete(i);
        release_out.delete(i);
      end
    end

    // One credit per output and slot, none while the output is stopped
    for (int d = 0; d < OUTS; d++) begin
      if (credit_on && !stop_seen[d] && outstanding[d] < CAP) begin
        outstanding[d]++;
        tokens[d]++;
      end
    end

    // Egress room for this slot
    for (int d = 0; d < OUTS; d++) begin
      eg_rdy[d] = !stall[d] && (EG_CELLS - eg_occ[d] >= EG_ROOM);
      stall_run[d] = eg_rdy[d] ? 0 : (stall_run[d] < STALL_SLOTS) ? stall_run[d] + 1 : STALL_SLOTS;
      if (stall_run[d] == STALL_SLOTS) stall_seen[d] = 1'b1;
    end

    // Planned reads of this slot
    // Hostile traffic can make the module take an output off its plan for a
    // shared read bank, so delivery slots are not checked there.
    for (int d = 0; d < OUTS; d++) begin
      if (planned[d] && test_mode != M_HOSTILE) begin
        foreach (mq[d][i]) begin
          if (mq[d][i].plan == slot && mq[d][i].due == NO_SLOT && !mq[d][i].untimed) begin
            if (eg_rdy[d]) begin
              mq[d][i].due = slot + READ_TO_EGRESS;
            end else begin
              planned[d] = 1'b0;
              left_at[d] = slot;
              $display("slot %0d: output %0d leaves its plan", slot, d);
            end
          end
        end
      end
    end
  endtask

  task automatic end_of_slot();
    for (int d = 0; d < OUTS; d++) begin
      if (!stall[d] && eg_occ[d] > 0 && ($urandom_range(999) < int'(drain_prob * 1000.0))) begin
        eg_occ[d]--;
      end
      // The output plans again after a slot that began with none of its cells held
      if (!planned[d] && slot >= left_at[d] + 2) begin
        bit held;
        held = 1'b0;
        foreach (mq[d][i]) if (mq[d][i].arrival < slot - 1) held = 1'b1;
        if (!held) begin
          planned[d] = 1'b1;
          $display("slot %0d: output %0d back on its plan", slot, d);
        end
      end
    end
  endtask

  // Check one delivered cell against the head of its output's queue
  logic [OUTS-1:0][BEAT_DATA_W-1:0] first_data;

  task automatic check_first_beat(int d);
    cell_t item;
    if (mq[d].size() == 0) begin
      fail($sformatf("output %0d delivered a cell nobody sent", d));
      return;
    end
    item = mq[d].pop_front();
    eg_occ[d]++;
    if (eg_occ[d] > EG_CELLS) fail($sformatf("output %0d egress overflow", d));
    if (!eg_route_ok[d] || !eg_meta_ok[d]) fail($sformatf("output %0d bad header", d));
    if (eg_hdr_corr[d]) fail($sformatf("output %0d header left uncorrected", d));
    if (int'(eg_route[d].dst) != J_IDX * OUTS + d || int'(eg_route[d].src) != item.src ||
        int'(eg_route[d].cls) != item.cls || int'(eg_meta[d].seq) != (item.seq & 16'hffff)) begin
      fail($sformatf(
           "output %0d order: got src %0d seq %0d, expected src %0d seq %0d",
           d,
           eg_route[d].src,
           eg_meta[d].seq,
           item.src,
           item.seq
           ));
    end
    if (eg_meta[d].err != item.err) fail($sformatf("output %0d error mark %0b", d, eg_meta[d].err));
    if (item.due != NO_SLOT) begin
      timed[d]++;
      if (slot != item.due) begin
        fail(
            $sformatf(
            "output %0d cell seq %0d due in slot %0d, delivered in %0d", d, item.seq, item.due, slot
            ));
      end
    end
    if (!item.err) begin
      if (eg_beat_corr[d] || eg_beat_uncorr[d]) fail($sformatf("output %0d beat not clean", d));
      if (eg_data[d] != payload(item.src, item.cls, item.seq, 0)) begin
        fail($sformatf("output %0d first beat data", d));
      end
    end
    first_data[d] = payload(item.src, item.cls, item.seq, 1);
    delivered[d]++;
    freed_model[d]++;
    outstanding[d]--;
  endtask

  bit [OUTS-1:0] second_due;

  // ---------------------------------------------------------------------------
  // Clocked stimulus, driven at the falling edge

  int test_mode;
  int stalled_out;
  int phase_slots;

  localparam int M_IDLE = 0;
  localparam int M_BURST = 1;
  localparam int M_FILL = 2;
  localparam int M_LOAD = 3;
  localparam int M_RANDOM = 4;
  localparam int M_ERRORS = 5;
  localparam int M_HOSTILE = 6;

  // Hostile traffic: arrival pattern, stall schedule and allocator watch
  int hostile_pattern;
  int hostile_left;
  int hostile_next_out;
  int stall_left[OUTS];
  longint clashes;
  longint no_bank;
  longint peak_held;

  real load;

  task automatic make_arrivals();
    int outs[$];
    case (test_mode)
      M_FILL, M_LOAD: begin
        for (int d = 0; d < OUTS; d++) begin
          if ($urandom_range(999) < int'(load * 1000.0) && take_token(d)) outs.push_back(d);
        end
        foreach (outs[i]) add_cell(outs[i]);
      end
      M_RANDOM, M_ERRORS: begin
        int tries;
        tries = $urandom_range(LANES - slot_arrivals.size());
        for (int i = 0; i < tries; i++) begin
          int d;
          d = $urandom_range(OUTS - 1);
          if ($urandom_range(999) < int'(load * 1000.0) && take_token(d)) begin
            inject_e inject;
            kind_e   kind;
            inject = E_NONE;
            kind   = K_CELL;
            if (test_mode == M_ERRORS) begin
              case ($urandom_range(
                  9
              ))
                0: inject = E_HDR_SINGLE;
                1: inject = E_DATA_SINGLE;
                2: inject = E_DATA_DOUBLE;
                3: kind = K_DROP;
                4: kind = K_META_BAD;
                default: ;
              endcase
            end
            add_cell(d, inject, kind);
          end
        end
        if (test_mode == M_ERRORS && slot_arrivals.size() < LANES && $urandom_range(3) == 0) begin
          add_cell($urandom_range(OUTS - 1), E_NONE, K_VOID);
        end
      end
      M_HOSTILE: hostile_arrivals();
      default:   ;
    endcase
  endtask

  // Add up to count cells for one output, as far as its credits go
  task automatic add_cells(int out, int count);
    for (int i = 0; i < count && slot_arrivals.size() < LANES; i++) begin
      if (take_token(out)) add_cell(out);
    end
  endtask

  // Switch stalls on and off, and change the arrival pattern now and then
  localparam int P_BURST = 0;
  localparam int P_SPREAD = 1;
  localparam int P_PAIRS = 2;
  localparam int P_HOT = 3;
  localparam int P_RANDOM = 4;
  localparam int P_HOARD = 5;
  localparam int P_FLOOD = 6;

  task automatic hostile_schedule();
    if (hostile_left == 0) begin
      // Collect credits, then flood with every egress stalled, between the other patterns
      if (hostile_pattern == P_HOARD) begin
        hostile_pattern = P_FLOOD;
        hostile_left = $urandom_range(150, 250);
        for (int d = 0; d < OUTS; d++) stall_left[d] = hostile_left + $urandom_range(40);
      end else if (hostile_pattern != P_FLOOD && $urandom_range(2) == 0) begin
        hostile_pattern = P_HOARD;
        hostile_left = $urandom_range(130, 200);
      end else begin
        hostile_pattern = $urandom_range(P_RANDOM);
        hostile_left = $urandom_range(40, 160);
      end
      drain_prob = 0.7 + 0.3 * real'($urandom_range(100)) / 100.0;
    end
    hostile_left--;
    for (int d = 0; d < OUTS; d++) begin
      if (stall_left[d] > 0) begin
        stall_left[d]--;
        stall[d] = (stall_left[d] != 0);
      end else if (hostile_pattern != P_HOARD && $urandom_range(299) == 0) begin
        stall_left[d] = $urandom_range(20, 300);
        stall[d] = 1'b1;
      end
    end
  endtask

  task automatic hostile_arrivals();
    hostile_schedule();
    case (hostile_pattern)
      // Eight cells of one output, outputs in turn, so plans run far ahead
      P_BURST: begin
        add_cells(hostile_next_out, LANES);
        hostile_next_out = (hostile_next_out + 1) % OUTS;
      end
      P_SPREAD: for (int d = 0; d < OUTS; d++) add_cells(d, 1);
      P_PAIRS: begin
        int first;
        first = $urandom_range(OUTS - 1);
        add_cells(first, LANES / 2);
        add_cells((first + 1 + $urandom_range(OUTS - 2)) % OUTS, LANES / 2);
      end
      P_HOT: begin
        int hot[3];
        foreach (hot[i]) hot[i] = $urandom_range(OUTS - 1);
        for (int i = 0; i < LANES; i++) add_cells(hot[$urandom_range(2)], 1);
      end
      P_HOARD:  ;
      // Spend every credit, bursts of one output at a time
      P_FLOOD: begin
        for (int i = 0; i < OUTS && slot_arrivals.size() < LANES; i++) begin
          add_cells(hostile_next_out, 1 + $urandom_range(LANES - 1));
          hostile_next_out = (hostile_next_out + 1) % OUTS;
        end
      end
      default:  for (int i = 0; i < LANES; i++) add_cells($urandom_range(OUTS - 1), 1);
    endcase
  endtask

  // Count the allocator's picks that share a read slot or find no bank
  always @(negedge clk) begin
    if (rst_n && tb.ph) begin
      for (int a = 0; a < LANES; a++) begin
        if (u_dut.pick_wr[a] && !u_dut.pick_ok[a]) no_bank++;
        if (u_dut.pick_wr[a] && u_dut.pick_ok[a] && u_dut.pick_clash[a]) clashes++;
      end
    end
  end

  // Sample the egress links of the current cycle
  task automatic check_phase0();
    second_due = '0;
    for (int d = 0; d < OUTS; d++) begin
      if (eg[d].vld && eg[d].sop) begin
        check_first_beat(d);
        second_due[d] = 1'b1;
      end else if (eg[d].vld) begin
        fail($sformatf("output %0d beat without start", d));
      end
    end
  endtask

  task automatic check_phase1();
    for (int d = 0; d < OUTS; d++) begin
      if (second_due[d]) begin
        if (!eg[d].vld || eg[d].sop) fail($sformatf("output %0d second beat missing", d));
        else if (eg_data[d] != first_data[d] && !eg_beat_uncorr[d]) begin
          fail($sformatf("output %0d second beat data", d));
        end
      end else if (eg[d].vld) begin
        fail($sformatf("output %0d stray second beat", d));
      end
    end
  endtask

  // Drive and sample at the falling edge, so each cycle's inputs are settled before it ends
  task automatic run_slot();
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 1'b0;
    end
    tb.ph   = 1'b0;
    tb.slot = SLOT_W_MAX'(slot);
    check_phase0();
    start_of_slot();
    make_arrivals();
    launch_slot();
    @(negedge clk);
    tb.ph = 1'b1;
    check_phase1();
    end_of_slot();
    slot++;
  endtask

  // Drive every slot from one process
  // The simulator copies a task with timing controls into each caller, and
  // the slot task has one caller only to keep the compiled model small.
  int slots_left = 0;

  initial begin
    forever begin
      wait (slots_left != 0);
      run_slot();
      slots_left--;
    end
  end

  task automatic run_slots(int count);
    slots_left = count;
    wait (slots_left == 0);
  endtask

  function automatic int cells_held();
    int total;
    total = 0;
    for (int d = 0; d < OUTS; d++) total += mq[d].size();
    return total;
  endfunction

  task automatic drain(string name);
    int guard;
    test_mode = M_IDLE;
    guard = 0;
    while ((cells_held() != 0 || release_at.size() != 0) && guard < 4000) begin
      run_slots(1);
      guard++;
    end
    run_slots(8);
    if (cells_held() != 0) fail($sformatf("%s: %0d cells never delivered", name, cells_held()));
    for (int d = 0; d < OUTS; d++) begin
      if (freed_dut[d] != freed_model[d]) begin
        fail($sformatf(
             "%s: output %0d freed %0d, expected %0d", name, d, freed_dut[d], freed_model[d]));
      end
      if (!planned[d]) fail($sformatf("%s: output %0d never returned to its plan", name, d));
      if (stop_seen[d]) fail($sformatf("%s: output %0d still stopped", name, d));
    end
    $display("%s: drained at slot %0d, delivered %0d cells, %0d on their planned slot", name, slot,
             total(delivered), total(timed));
  endtask

  function automatic longint total(longint values[OUTS]);
    longint sum;
    sum = 0;
    foreach (values[i]) sum += values[i];
    return sum;
  endfunction

  // Forget everything the reset cleared in the module and its egress
  task automatic reset_model();
    foreach (mq[d]) begin
      mq[d].delete();
      outstanding[d] = 0;
      tokens[d] = 0;
      ahead[d] = 0;
      planned[d] = 1'b1;
      left_at[d] = 0;
      eg_occ[d] = 0;
      stop_seen[d] = 1'b0;
      rejoined[d] = 1'b0;
      written_last[d] = 0;
      stall_run[d] = 0;
      stall_seen[d] = 1'b0;
      freed_dut[d] = 0;
      freed_model[d] = 0;
    end
    release_at.delete();
    release_out.delete();
    second_due = '0;
    slot_arrivals.delete();
    slot += 2;
  endtask

  // Compare event totals with the model, then start counting afresh
  task automatic check_events(string name);
    if (got_void != exp_void)
      fail($sformatf("%s: void_drop %0d, expected %0d", name, got_void, exp_void));
    if (got_hdr_drop != exp_hdr_drop) begin
      fail($sformatf("%s: hdr_drop %0d, expected %0d", name, got_hdr_drop, exp_hdr_drop));
    end
    if (got_corr != exp_corr) begin
      fail($sformatf("%s: ecc_corr %0d, expected %0d", name, got_corr, exp_corr));
    end
    if (got_uncorr != exp_uncorr) begin
      fail($sformatf("%s: ecc_uncorr %0d, expected %0d", name, got_uncorr, exp_uncorr));
    end
    if (got_mismatch != 0) fail($sformatf("%s: q_mismatch %0d, expected 0", name, got_mismatch));
    if (got_fatal != exp_fatal) begin
      fail($sformatf("%s: fatal %0b, expected %0b", name, got_fatal, exp_fatal));
    end
    $display("%s: events void %0d, hdr_drop %0d, corrected %0d, uncorrectable %0d, fatal %0b",
             name, got_void, got_hdr_drop, got_corr, got_uncorr, got_fatal);
    {exp_void, exp_hdr_drop, exp_corr, exp_uncorr} = '0;
    {got_void, got_hdr_drop, got_corr, got_uncorr, got_mismatch} = '0;
    {exp_fatal, got_fatal} = '0;
  endtask

  task automatic wait_tokens(int out, int count);
    int guard;
    guard = 0;
    while (tokens[out] < count && guard < 4 * CAP) begin
      run_slots(1);
      guard++;
    end
    if (tokens[out] < count)
      $fatal(1, "tb_om: output %0d holds %0d credits, waiting for %0d", out, tokens[out], count);
  endtask

  // ---------------------------------------------------------------------------
  // Single-bit errors in the address queues

  // Entries per address queue, one RAM of AQ_DEPTH rows per lane
  localparam int AQ_DEPTH = 1 << $clog2((CAP + LANES - 1) / LANES);
  localparam int AQ_ENTRIES = LANES * AQ_DEPTH;
  localparam int AQ_FLIPS = 3;

  event aq_flip_ev;
  int   aq_flips;

  // Flip one bit in each of the AQ_FLIPS entries behind the head of every queue
  // Only entries behind the head are flipped, because the head entry is
  // already held outside the RAM and is never read from it again.
  for (genvar d = 0; d < OUTS; d++) begin : g_aq_flip
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      always @(aq_flip_ev) begin
        for (int behind = 1; behind <= AQ_FLIPS; behind++) begin
          int pos;
          pos = (int'(u_dut.g_aq[d].u_aq.head_q) + behind) % AQ_ENTRIES;
          if (pos % LANES == l) begin
            u_dut.g_aq[d].u_aq.g_lane[l].u_ram.g_flops.mem[pos/LANES][behind+d] ^= 1'b1;
            aq_flips++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests

  int busy_slots[OUTS];

  initial begin
    int seed;
    void'($urandom(32'h0e11));
    errors = 0;
    slot = 0;
    tb = '0;
    eg_rdy = '0;
    clear_lanes();
    drain_prob = 1.0;
    credit_on = 1'b1;
    load = 0.0;
    clashes = 0;
    no_bank = 0;
    hostile_next_out = 0;
    hostile_pattern = 0;
    hostile_left = 0;
    foreach (planned[d]) begin
      planned[d] = 1'b1;
      rejoined[d] = 1'b0;
      stall_run[d] = 0;
      stall_seen[d] = 1'b0;
      outstanding[d] = 0;
      tokens[d] = 0;
      ahead[d] = 0;
      eg_occ[d] = 0;
      stall[d] = 1'b0;
      seq_next[d] = 0;
    end
    test_mode = M_IDLE;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_slots(1);
    run_slots(4);

    // Eight arrivals for one output in one slot
    $display("burst: eight cells for output 5 in one slot");
    wait_tokens(5, LANES);
    for (int i = 0; i < LANES; i++) begin
      void'(take_token(5));
      add_cell(5);
    end
    run_slots(1);
    drain("burst");

    // Every output stalled until the buffer is full
    $display("fill: all outputs stalled up to %0d cells", OUTS * CAP);
    for (int d = 0; d < OUTS; d++) wait_tokens(d, CAP);
    foreach (stall[d]) stall[d] = 1'b1;
    test_mode = M_FILL;
    load = 1.0;
    while (cells_held() < OUTS * CAP) run_slots(1);
    test_mode = M_IDLE;
    run_slots(6);
    begin
      int free_total;
      free_total = 0;
      for (int b = 0; b < CFG.om_banks; b++) begin
        free_total += int'(u_dut.u_alloc.free_q[b]);
      end
      $display("fill: model holds %0d cells, buffer has %0d free rows", cells_held(), free_total);
      if (free_total != CFG.om_banks * ROWS - OUTS * CAP) begin
        fail($sformatf("fill: buffer free rows %0d", free_total));
      end
    end
    for (int d = 0; d < OUTS; d++) begin
      if (!stop_seen[d]) fail($sformatf("fill: output %0d not stopped", d));
    end

    // Corrupt queued entries, each to be corrected and counted once when read
    aq_flips = 0;
    ->aq_flip_ev;
    run_slots(1);
    $display("fill: %0d single-bit errors placed in the address queues", aq_flips);
    if (aq_flips != OUTS * AQ_FLIPS) fail($sformatf("fill: %0d address-queue flips", aq_flips));
    exp_corr += aq_flips;
    foreach (stall[d]) stall[d] = 1'b0;
    drain("fill");

    // Two cells per output into a buffer filled to 16 cells below its credits
    $display("crowd: buffer filled to %0d cells, then two cells per output in a slot",
             OUTS * CAP - 2 * OUTS);
    for (int d = 0; d < OUTS; d++) wait_tokens(d, CAP);
    foreach (stall[d]) stall[d] = 1'b1;
    test_mode = M_FILL;
    load = 1.0;
    while (cells_held() < OUTS * CAP - 2 * OUTS) run_slots(1);
    test_mode = M_IDLE;
    run_slots(6);
    begin
      string spread;
      spread = "";
      for (int b = 0; b < CFG.om_banks; b++) begin
        spread = {spread, $sformatf(" %0d", int'(u_dut.u_alloc.free_q[b]))};
      end
      $display("crowd: free rows per bank:%s", spread);
    end
    for (int half = 0; half < 2; half++) begin
      for (int d = half * OUTS / 2; d < (half + 1) * OUTS / 2; d++) begin
        repeat (2) begin
          if (!take_token(d)) fail($sformatf("crowd: output %0d out of credits", d));
          add_cell(d);
        end
      end
      run_slots(1);
    end
    run_slots(6);
    begin
      int free_total;
      free_total = 0;
      for (int b = 0; b < CFG.om_banks; b++) begin
        free_total += int'(u_dut.u_alloc.free_q[b]);
      end
      if (free_total != CFG.om_banks * ROWS - OUTS * CAP)
        fail($sformatf(
             "crowd: %0d free rows left, expected %0d", free_total, CFG.om_banks * ROWS - OUTS * CAP
             ));
    end
    foreach (stall[d]) stall[d] = 1'b0;
    drain("crowd");

    // One output stalled under load, the rest keep their plan
    $display("stall: output 3 stalled for 20 slots at 0.9 load");
    test_mode = M_LOAD;
    load = 0.9;
    run_slots(300);
    stall[3] = 1'b1;
    run_slots(20);
    stall[3] = 1'b0;
    $display("stall: released at slot %0d with %0d cells of output 3 held, %0d tokens", slot,
             mq[3].size(), tokens[3]);
    begin
      longint timed_before[OUTS];
      timed_before = timed;
      run_slots(600);
      if (!stop_ever[3]) fail("stall: output 3 never reported stop");
      for (int d = 0; d < OUTS; d++) begin
        if (d != 3 && timed[d] - timed_before[d] < 400) begin
          fail($sformatf(
               "stall: output %0d kept its plan for only %0d cells", d, timed[d] - timed_before[d]
               ));
        end
      end
      $display("stall: output 3 planned again: %0b, on-plan deliveries after release %0d",
               planned[3], timed[3] - timed_before[3]);
    end
    drain("stall");

    // Errors, voids and dropped cells
    $display("errors: voids, dropped cells, header and data errors");
    test_mode = M_ERRORS;
    load = 0.5;
    run_slots(200);
    add_cell(1, E_NONE, K_ROUTE_BAD);
    add_cell(6, E_NONE, K_MODULE_BAD);
    run_slots(200);
    drain("errors");

    // Random traffic with random egress room
    for (int run = 0; run < 3; run++) begin
      seed = 1000 + run;
      void'($urandom(seed));
      $display("random: seed %0d", seed);
      test_mode = M_RANDOM;
      load = 0.6 + 0.15 * run;
      drain_prob = 0.95 - 0.1 * run;
      run_slots(700);
      drain_prob = 1.0;
      drain($sformatf("random %0d", seed));
    end

    // Hostile traffic at the credit cap on several seeds
    for (int run = 0; run < 4; run++) begin
      seed = 2000 + run;
      void'($urandom(seed));
      $display("hostile: seed %0d, every output at its credit cap", seed);
      test_mode = M_HOSTILE;
      // Start with a full buffer, then mix the patterns
      hostile_pattern = P_HOARD;
      hostile_left = 140;
      peak_held = 0;
      foreach (stall_left[d]) stall_left[d] = 0;
      for (int i = 0; i < 4000; i++) begin
        run_slots(1);
        if (cells_held() > peak_held) peak_held = cells_held();
      end
      foreach (stall[d]) stall[d] = 1'b0;
      drain_prob = 1.0;
      drain($sformatf("hostile %0d", seed));
      $display("hostile %0d: most cells held %0d, shared read slots %0d, writes with no bank %0d",
               seed, peak_held, clashes, no_bank);
      if (no_bank != 0) fail($sformatf("hostile %0d: %0d writes found no bank", seed, no_bank));
      if (peak_held < OUTS * CAP - LANES) begin
        fail($sformatf(
             "hostile %0d: buffer never came near its credits (%0d cells)", seed, peak_held));
      end
    end

    // Every plan's banks reported reserved for a few slots, so writes share read slots
    $display("clash: reservations forced full for 12 slots under random traffic");
    test_mode = M_HOSTILE;
    hostile_pattern = P_RANDOM;
    hostile_left = 1000;
    drain_prob = 1.0;
    foreach (stall_left[d]) stall_left[d] = 0;
    foreach (stop_ever[d]) stop_ever[d] = 1'b0;
    begin
      longint clashes_before;
      int stopped;
      run_slots(100);
      clashes_before = clashes;
      force u_dut.busy = '1;
      run_slots(12);
      release u_dut.busy;
      run_slots(100);
      foreach (stall[d]) stall[d] = 1'b0;
      drain("clash");
      stopped = 0;
      foreach (stop_ever[d]) stopped += int'(stop_ever[d]);
      $display("clash: %0d writes shared a read slot, %0d outputs left their plan",
               clashes - clashes_before, stopped);
      if (clashes == clashes_before) fail("clash: no write shared a read slot");
      if (stopped == 0) fail("clash: no output left its plan");
    end

    run_slots(4);
    check_events("traffic");

    // Reset in mid-traffic, then cells in the first cycle after it
    $display("reset: reset under random traffic at slot %0d", slot + 150);
    test_mode = M_RANDOM;
    load = 0.8;
    drain_prob = 0.9;
    run_slots(150);
    test_mode = M_IDLE;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_model();
    release_reset = 1'b1;
    for (int d = 0; d < OUTS; d++) begin
      outstanding[d] = 1;
      add_cell(d);
    end
    run_slots(1);
    drain("reset");
    test_mode = M_RANDOM;
    load = 0.7;
    run_slots(200);
    drain("after reset");
    run_slots(4);
    check_events("after reset");

    if (errors != 0) $fatal(1, "tb_om: %0d errors", errors);
    $display("PASS tb_om: %0d cells delivered, %0d on their planned slot", total(delivered), total(
             timed));
    $finish;
  end

  // Stop a hung run, which would otherwise spin until the mutant time limit
  initial begin
    #600us;
    $fatal(1, "tb_om: timeout");
  end

endmodule
