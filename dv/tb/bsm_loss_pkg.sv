// Cycle accounting classes

package bsm_loss_pkg;

  // Dispatch classes, exactly one per running thread and cycle
  typedef enum int unsigned {
    DS_DISPATCH,
    DS_OTHER_THREAD,
    DS_FLUSH_STOP,
    DS_REFILL_DIRECTION,
    DS_REFILL_TARGET,
    DS_REFILL_RETURN,
    DS_REFILL_PREDECODE,
    DS_REFILL_REFETCH,
    DS_REFILL_TRAP,
    DS_FETCH_MISS,
    DS_FETCH_OTHER,
    DS_CAP_ROB,
    DS_CAP_IQ,
    DS_IQ_FULL,
    DS_CAP_LQ,
    DS_CAP_SQ,
    DS_CAP_PREG,
    DS_CAP_CKPT,
    DS_UNEXPLAINED,
    NUM_DS
  } ds_class_e;

  // Retirement classes, one per running thread and cycle without a retirement
  typedef enum int unsigned {
    RT_EMPTY,
    RT_LOAD,
    RT_SERIAL,
    RT_EXECUTE,
    RT_READY,
    NUM_RT
  } rt_class_e;

  // Events
  typedef enum int unsigned {
    EV_MISPREDICT_DIRECTION,
    EV_MISPREDICT_TARGET,
    EV_MISPREDICT_RETURN,
    EV_DIRECTION_OTHER,
    EV_TARGET_OTHER,
    EV_PREDECODE_REDIRECT,
    EV_BTB_PUSH,
    EV_BTB_DROP,
    EV_BTB_EVICT_OTHER,
    EV_PHT_DROP,
    EV_FETCH_REQUEST,
    EV_FETCH_MISS,
    EV_LOAD_MISS,
    EV_REPLAY,
    EV_ORDER_MARK,
    EV_THREAD_FLUSH,
    EV_DISPATCHED,
    NUM_EV
  } event_e;

  localparam int unsigned NUM_COUNTS = NUM_DS + NUM_RT + NUM_EV;
  localparam int unsigned RT_BASE = NUM_DS;
  localparam int unsigned EV_BASE = NUM_DS + NUM_RT;

  function automatic string count_name(int unsigned index);
    string names[NUM_COUNTS] = '{
        "dispatch",
        "other thread dispatching",
        "flush, stop or rebuild",
        "refill after direction mispredict",
        "refill after target mispredict",
        "refill after return mispredict",
        "refill after predecode redirect",
        "refill after refetch",
        "refill after trap",
        "fetch queue empty, fetch miss",
        "fetch queue empty, other",
        "reorder-buffer cap",
        "issue-queue cap",
        "issue queue full",
        "load-queue cap",
        "store-queue cap",
        "register quota",
        "checkpoints",
        "unexplained",
        "no retire: reorder buffer empty",
        "no retire: load at head",
        "no retire: head-only at head",
        "no retire: head executing",
        "no retire: head ready",
        "mispredicts, direction",
        "mispredicts, target",
        "mispredicts, return",
        "mispredicts on other thread's counter",
        "mispredicts on other thread's eviction",
        "predecode redirects",
        "BTB updates queued",
        "BTB updates dropped",
        "BTB entries evicted by other thread",
        "counter updates dropped",
        "fetch requests",
        "fetch misses",
        "load misses",
        "dependants replayed",
        "ordering marks",
        "thread flushes",
        "micro-ops dispatched"
    };
    return names[index];
  endfunction

endpackage
