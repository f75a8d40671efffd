// Cycle accounting monitor

module bsm_loss_monitor
  import bsm_pkg::*;
  import bsm_fetch_pkg::*;
  import bsm_loss_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input config_e                                               cfg_i,
    input flush_t        [NUM_THREADS-1:0]                       flush_i,
    input tflush_req_t   [NUM_THREADS-1:0]                       tflush_req_i,
    input logic          [NUM_THREADS-1:0]                       dispatch_stop_i,
    input logic                                                  rename_busy_i,
    input fq_entry_t     [NUM_THREADS-1:0][    GROUP_WIDTH-1:0]  fq_head_i,
    input logic          [NUM_THREADS-1:0][       FQ_CNT_W-1:0]  fq_count_i,
    input logic                                                  pick_valid_i,
    input logic                                                  pick_thread_i,
    input logic          [NUM_THREADS-1:0]                       eligible_i,
    input logic          [GROUP_WIDTH-1:0]                       de_valid_i,
    input logic          [NUM_THREADS-1:0][    GROUP_WIDTH:0]    fits_rob_i,
    input logic          [NUM_THREADS-1:0][    GROUP_WIDTH:0]    fits_lq_i,
    input logic          [NUM_THREADS-1:0][    GROUP_WIDTH:0]    fits_sq_i,
    input logic          [NUM_THREADS-1:0][    GROUP_WIDTH:0]    fits_preg_i,
    input logic          [NUM_THREADS-1:0][    GROUP_WIDTH:0]    fits_ckpt_i,
    input logic          [    NUM_IQS-1:0][NUM_THREADS-1:0][GROUP_WIDTH:0] fits_iq_i,
    input logic          [    NUM_IQS-1:0][NUM_THREADS-1:0][   IQ_CNT_W-1:0] iq_count_i,
    input logic          [    NUM_IQS-1:0][NUM_THREADS-1:0][PREG_CNT_W+1:0] iq_flight_i,
    input br_resolve_t   [NUM_RESOLVE-1:0]                       resolve_i,
    input logic          [NUM_RESOLVE-1:0]                       train_live_i,
    input ftq_entry_t    [NUM_RESOLVE-1:0]                       train_entry_i,
    input logic                                                  redirect_f3_i,
    input logic                                                  thread_f3_i,
    input logic          [            2:0]                       btb_push_i,
    input logic          [            2:0]                       btb_dropped_i,
    input logic          [            2:0]                       btb_push_thread_i,
    input logic          [NUM_RESOLVE-1:0]                       pht_dropped_i,
    input logic          [NUM_RESOLVE-1:0]                       pht_push_i,
    input logic          [NUM_RESOLVE-1:0][  PHT_ROW_W-1:0]      pht_push_row_i,
    input logic          [NUM_RESOLVE-1:0][  PHT_COL_W-1:0]      pht_push_col_i,
    input logic          [NUM_RESOLVE-1:0]                       pht_push_thread_i,
    input logic                                                  btb_write_i,
    input logic          [  BTB_SET_W-1:0]                       btb_write_set_i,
    input logic          [  BTB_WAY_W-1:0]                       btb_write_way_i,
    input logic          [BTB_ENTRY_W-1:0]                       btb_write_entry_i,
    input logic                                                  ifetch_req_valid_i,
    input logic                                                  ifetch_req_ready_i,
    input logic          [IFETCH_ID_W-1:0]                       ifetch_req_id_i,
    input logic                                                  ifetch_rsp_valid_i,
    input logic          [IFETCH_ID_W-1:0]                       ifetch_rsp_id_i,
    input logic                                                  dmem_req_valid_i,
    input logic                                                  dmem_req_ready_i,
    input logic          [  DMEM_ID_W-1:0]                       dmem_req_id_i,
    input dmem_op_e                                              dmem_req_op_i,
    input logic                                                  dmem_req_hart_i,
    input logic                                                  dmem_rsp_valid_i,
    input logic          [  DMEM_ID_W-1:0]                       dmem_rsp_id_i,
    input logic          [NUM_ISSUE_PORTS-1:0]                   cancel_ex_i,
    input exec_t         [NUM_ISSUE_PORTS-1:0]                   exec_i,
    input refetch_t                                              refetch_i,
    input retire_t       [NUM_THREADS-1:0][    GROUP_WIDTH-1:0]  retire_i,
    input logic          [NUM_THREADS-1:0]                       head_valid_i,
    input logic          [NUM_THREADS-1:0]                       head_complete_i,
    input logic          [NUM_THREADS-1:0]                       head_load_i,
    input logic          [NUM_THREADS-1:0]                       head_serial_i
);

  localparam int unsigned NUM_FETCH_IDS = 1 << IFETCH_ID_W;
  localparam int unsigned FETCH_MISS_AGE = 3;

  // Running totals since reset, read by the window monitor at both edges
  longint unsigned counts[NUM_THREADS][NUM_COUNTS];

  typedef enum int unsigned {
    CAUSE_NONE,
    CAUSE_DIRECTION,
    CAUSE_TARGET,
    CAUSE_RETURN,
    CAUSE_PREDECODE,
    CAUSE_REFETCH,
    CAUSE_TRAP
  } cause_e;

  cause_e          pending[NUM_THREADS];
  cause_e          last_mispredict[NUM_THREADS];
  logic            last_refetch[NUM_THREADS];
  int unsigned     fetch_age[NUM_FETCH_IDS];
  logic            fetch_open[NUM_FETCH_IDS];
  longint unsigned data_sent[DMEM_IDS];
  logic            data_read[DMEM_IDS];
  logic            data_hart[DMEM_IDS];
  longint unsigned cycle;

  // Owners of the predictor entries, for the losses of one thread to the
  // other. An entry is named by its thread, set, tag and slot.
  localparam int unsigned NAME_W = 1 + BTB_SET_W + BTB_TAG_W + FETCH_SLOT_W;

  logic                    btb_owner[BTB_SETS][BTB_WAYS];
  logic                    btb_held[BTB_SETS][BTB_WAYS];
  logic [NAME_W-1:0]       btb_name[BTB_SETS][BTB_WAYS];
  bit                      btb_lost[logic [NAME_W-1:0]];
  logic                    btb_queue[$];
  logic                    pht_owner[PHT_ROWS][PHT_COUNTERS_PER_ROW];

  // Resolutions of the last cycle, which training reads now
  br_resolve_t [NUM_RESOLVE-1:0] resolve_q;

  always @(posedge clk_i) resolve_q <= resolve_i;

  initial begin
    cycle = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      pending[t] = CAUSE_NONE;
      last_mispredict[t] = CAUSE_DIRECTION;
      last_refetch[t] = 1'b0;
      for (int c = 0; c < NUM_COUNTS; c++) counts[t][c] = 0;
    end
    for (int i = 0; i < NUM_FETCH_IDS; i++) begin
      fetch_age[i]  = 0;
      fetch_open[i] = 1'b0;
    end
    for (int s = 0; s < BTB_SETS; s++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        btb_owner[s][w] = 1'b0;
        btb_held[s][w]  = 1'b0;
        btb_name[s][w]  = '0;
      end
    end
    for (int r = 0; r < PHT_ROWS; r++) begin
      for (int c = 0; c < PHT_COUNTERS_PER_ROW; c++) pht_owner[r][c] = 1'b0;
    end
    for (int i = 0; i < DMEM_IDS; i++) begin
      data_sent[i] = 0;
      data_read[i] = 1'b0;
      data_hart[i] = 1'b0;
    end
  end

  // Tell a BTB miss from a direction mispredict by the prediction's ways
  function automatic cause_e mispredict_kind(br_resolve_t resolve, ftq_entry_t entry);
    logic held;
    if (resolve.ctrl == CTRL_RETURN) return CAUSE_RETURN;
    if (resolve.ctrl != CTRL_BRANCH) return CAUSE_TARGET;
    held = 1'b0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (entry.btb_usable[w] && (entry.btb_slot[w] == resolve.pc[BLOCK_W-1:2])) held = 1'b1;
    end
    return (resolve.taken && !held) ? CAUSE_TARGET : CAUSE_DIRECTION;
  endfunction

  // Name the BTB entry that would hold a transfer of a thread
  function automatic logic [NAME_W-1:0] btb_entry_name(logic thread, logic [XLEN-1:0] pc);
    return {thread, btb_set(pc), btb_tag(pc), pc[BLOCK_W-1:2]};
  endfunction

  // Follow a BTB write. Its thread is that of the oldest queued update.
  function automatic void btb_written(logic [BTB_SET_W-1:0] set, logic [BTB_WAY_W-1:0] way,
                                      btb_entry_t entry);
    logic writer;
    logic [NAME_W-1:0] name;
    if (btb_queue.size() == 0) begin
      $error("loss monitor: a BTB write with no queued update");
      return;
    end
    writer = btb_queue.pop_front();
    if (btb_held[set][way]) begin
      btb_lost[btb_name[set][way]] = (btb_owner[set][way] != writer);
      if (btb_owner[set][way] != writer) counts[btb_owner[set][way]][EV_BASE+EV_BTB_EVICT_OTHER]++;
    end
    name = {writer, set, entry.tag, entry.slot};
    if (entry.valid) btb_lost[name] = 1'b0;
    btb_owner[set][way] = writer;
    btb_held[set][way]  = entry.valid;
    btb_name[set][way]  = name;
  endfunction

  function automatic ds_class_e refill_class(cause_e cause);
    case (cause)
      CAUSE_DIRECTION: return DS_REFILL_DIRECTION;
      CAUSE_TARGET:    return DS_REFILL_TARGET;
      CAUSE_RETURN:    return DS_REFILL_RETURN;
      CAUSE_PREDECODE: return DS_REFILL_PREDECODE;
      CAUSE_REFETCH:   return DS_REFILL_REFETCH;
      default:         return DS_REFILL_TRAP;
    endcase
  endfunction

  // Find why a thread with instructions dispatched none, from its first
  // entry and the registered room flags that dispersal tests
  function automatic ds_class_e blocked_class(int t);
    fq_entry_t entry;
    logic      queue_ok;
    int        queue;
    entry = fq_head_i[t][0];
    if (!fits_rob_i[t][1]) return DS_CAP_ROB;
    if (entry.fetch_error) return DS_UNEXPLAINED;
    if (entry.is_load && !fits_lq_i[t][1]) return DS_CAP_LQ;
    if (entry.is_store && !fits_sq_i[t][1]) return DS_CAP_SQ;
    if (entry.writes_rd && !fits_preg_i[t][1]) return DS_CAP_PREG;
    if (entry.needs_ckpt && !fits_ckpt_i[t][1]) return DS_CAP_CKPT;
    queue = int'(entry.iq);
    case (entry.iq)
      IQ_A: queue_ok = fits_iq_i[IQ_A][t][1] || fits_iq_i[IQ_B][t][1];
      IQ_B, IQ_M: queue_ok = fits_iq_i[queue][t][1];
      default: queue_ok = 1'b1;
    endcase
    if (!queue_ok) begin
      if (int'(iq_count_i[queue][t]) + int'(iq_flight_i[queue][t]) >= int'(iq_cap(cfg_i, t[0])))
        return DS_CAP_IQ;
      return DS_IQ_FULL;
    end
    return DS_UNEXPLAINED;
  endfunction

  function automatic logic fetch_waits(int t);
    for (int i = 0; i < NUM_FETCH_IDS; i++) begin
      if (fetch_open[i] && (i >> IFETCH_SLOT_W) == t && fetch_age[i] > FETCH_MISS_AGE) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Classify the cycle of every running thread, then follow the events
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_THREADS; t++) pending[t] = CAUSE_NONE;
      for (int i = 0; i < NUM_FETCH_IDS; i++) fetch_open[i] = 1'b0;
      for (int i = 0; i < DMEM_IDS; i++) data_read[i] = 1'b0;
    end else begin
      cycle++;

      // Dispatch side
      for (int t = 0; t < NUM_THREADS; t++) begin
        ds_class_e ds;
        if (!thread_runs(cfg_i, t[0])) continue;
        if (pick_valid_i && (pick_thread_i == t[0])) ds = DS_DISPATCH;
        else if (eligible_i[t]) ds = DS_OTHER_THREAD;
        else if (flush_i[t].valid || dispatch_stop_i[t] || rename_busy_i) ds = DS_FLUSH_STOP;
        else if (fq_count_i[t] == '0) begin
          if (pending[t] != CAUSE_NONE) ds = refill_class(pending[t]);
          else if (fetch_waits(t)) ds = DS_FETCH_MISS;
          else ds = DS_FETCH_OTHER;
        end else ds = blocked_class(t);
        counts[t][ds]++;
        if (ds == DS_DISPATCH) begin
          pending[t] = CAUSE_NONE;
          for (int k = 0; k < GROUP_WIDTH; k++) begin
            if (de_valid_i[k]) counts[t][EV_BASE+EV_DISPATCHED]++;
          end
        end
      end

      // Retirement side
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic any;
        rt_class_e rt;
        if (!thread_runs(cfg_i, t[0])) continue;
        any = 1'b0;
        for (int k = 0; k < GROUP_WIDTH; k++) any |= retire_i[t][k].valid;
        if (!any) begin
          if (!head_valid_i[t]) rt = RT_EMPTY;
          else if (head_complete_i[t]) rt = RT_READY;
          else if (head_serial_i[t]) rt = RT_SERIAL;
          else if (head_load_i[t]) rt = RT_LOAD;
          else rt = RT_EXECUTE;
          counts[t][RT_BASE+rt]++;
        end
      end

      // Mispredicts, from the trained resolutions of the last cycle
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        if (train_live_i[k] && resolve_q[k].mispredict) begin
          cause_e kind;
          kind = mispredict_kind(resolve_q[k], train_entry_i[k]);
          last_mispredict[resolve_q[k].thread] = kind;
          if (kind == CAUSE_DIRECTION && resolve_q[k].ctrl == CTRL_BRANCH
              && pht_owner[train_entry_i[k].row_addr][pht_col(train_entry_i[k].ghist, resolve_q[k].pc)]
                 != resolve_q[k].thread) begin
            counts[resolve_q[k].thread][EV_BASE+EV_DIRECTION_OTHER]++;
          end
          if (kind == CAUSE_TARGET) begin
            logic [NAME_W-1:0] name;
            name = btb_entry_name(resolve_q[k].thread, resolve_q[k].pc);
            if (btb_lost.exists(name) && btb_lost[name])
              counts[resolve_q[k].thread][EV_BASE+EV_TARGET_OTHER]++;
          end
          case (kind)
            CAUSE_RETURN: counts[resolve_q[k].thread][EV_BASE+EV_MISPREDICT_RETURN]++;
            CAUSE_TARGET: counts[resolve_q[k].thread][EV_BASE+EV_MISPREDICT_TARGET]++;
            default: counts[resolve_q[k].thread][EV_BASE+EV_MISPREDICT_DIRECTION]++;
          endcase
        end
      end

      // Redirects that empty a thread's fetch queue
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (tflush_req_i[t].valid) last_refetch[t] = (tflush_req_i[t].reason == TFLUSH_REFETCH);
        if (flush_i[t].valid) begin
          if (flush_i[t].kind == FLUSH_BRANCH) pending[t] = last_mispredict[t];
          else if (flush_i[t].kind == FLUSH_THREAD && last_refetch[t]) pending[t] = CAUSE_REFETCH;
          else pending[t] = CAUSE_TRAP;
          if (flush_i[t].kind != FLUSH_BRANCH) counts[t][EV_BASE+EV_THREAD_FLUSH]++;
        end else if (redirect_f3_i && (thread_f3_i == t[0])) begin
          if (pending[t] == CAUSE_NONE) pending[t] = CAUSE_PREDECODE;
          counts[t][EV_BASE+EV_PREDECODE_REDIRECT]++;
        end
      end

      // Predictor updates
      for (int p = 0; p < 3; p++) begin
        if (btb_push_i[p]) counts[btb_push_thread_i[p]][EV_BASE+EV_BTB_PUSH]++;
        if (btb_dropped_i[p]) counts[btb_push_thread_i[p]][EV_BASE+EV_BTB_DROP]++;
      end
      for (int k = 0; k < NUM_RESOLVE; k++) begin
        if (pht_dropped_i[k]) counts[resolve_q[k].thread][EV_BASE+EV_PHT_DROP]++;
        if (pht_push_i[k] && !pht_dropped_i[k])
          pht_owner[pht_push_row_i[k]][pht_push_col_i[k]] = pht_push_thread_i[k];
      end

      // BTB writes take the oldest queued update, pushes join behind them
      if (btb_write_i) btb_written(btb_write_set_i, btb_write_way_i, btb_entry_t'(btb_write_entry_i));
      for (int p = 0; p < 3; p++) begin
        if (btb_push_i[p] && !btb_dropped_i[p]) btb_queue.push_back(btb_push_thread_i[p]);
      end

      // Fetch requests and their ages
      for (int i = 0; i < NUM_FETCH_IDS; i++) begin
        if (fetch_open[i]) begin
          fetch_age[i]++;
          if (fetch_age[i] == FETCH_MISS_AGE + 1) counts[i>>IFETCH_SLOT_W][EV_BASE+EV_FETCH_MISS]++;
        end
      end
      if (ifetch_rsp_valid_i) fetch_open[ifetch_rsp_id_i] = 1'b0;
      if (ifetch_req_valid_i && ifetch_req_ready_i) begin
        fetch_open[ifetch_req_id_i] = 1'b1;
        fetch_age[ifetch_req_id_i]  = 0;
        counts[ifetch_req_id_i>>IFETCH_SLOT_W][EV_BASE+EV_FETCH_REQUEST]++;
      end

      // Data reads that took longer than a hit
      if (dmem_rsp_valid_i && data_read[dmem_rsp_id_i]) begin
        if (cycle - data_sent[dmem_rsp_id_i] > DMEM_HIT_LATENCY)
          counts[data_hart[dmem_rsp_id_i]][EV_BASE+EV_LOAD_MISS]++;
        data_read[dmem_rsp_id_i] = 1'b0;
      end
      if (dmem_req_valid_i && dmem_req_ready_i) begin
        data_read[dmem_req_id_i] = (dmem_req_op_i != DOP_STORE);
        data_sent[dmem_req_id_i] = cycle;
        data_hart[dmem_req_id_i] = dmem_req_hart_i;
      end

      // Replays and ordering marks
      for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
        if (cancel_ex_i[p]) counts[exec_i[p].payload.thread][EV_BASE+EV_REPLAY]++;
      end
      if (refetch_i.valid) counts[refetch_i.thread][EV_BASE+EV_ORDER_MARK]++;
    end
  end

endmodule
