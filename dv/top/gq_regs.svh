class gq_regs;
  static int ID, BUILD, SCRATCH, STATUS, CAV_EN, POLICY, STALE_LIMIT, SKEW_LIMIT;
  static int DEADLINE, DIGEST, SWAP, ARM_STATUS, CRC_RESULT, DISARM_CAUSE;
  static int TRIP_HI, TRIP_LO, PERSIST, TRIP_STATUS, CLEAR_KEY, CLEAR_MASK;
  static int TRIP_FIFO_STAT, TRIP_POP, MAX_LATENCY, IRQ_STATUS, IRQ_ENABLE, IRQ_RAW;
  static int MODULE_FAULT, BANK_ADDR, BANK_CMD, BANK_STATUS;
  static int PM_CTRL, PM_POST, PM_STATUS, DMA_ADDR_LO, DMA_ADDR_HI, DMA_CTRL, DMA_STATUS;
  static int TRIP_COUNT, DEADLINE_MISS, FAULT_GAP, FAULT_ORDER, FAULT_STALE, FAULT_FRAME;
  static int MISSED_CAPTURE, DROPPED, EVAL_COUNT;
  static int counters[$];  // every global counter, 0x180 to 0x1B8

  // Offsets and fields come from the software header through gq_regs_dpi.c, so that the
  // header is checked against the block.
  static function int offset(string name, int index = 0);
    int value = gq_reg(name, index);
    if (value < 0) gq_log::fatal($sformatf("register %s is not in the header", name));
    return value;
  endfunction

  static function int field(string name);
    int value = gq_field(name);
    if (value == -1) gq_log::fatal($sformatf("field %s is not in the header", name));
    return value;
  endfunction

  static function int get(string name, int value);
    return gq_field_get(name, value);
  endfunction

  static function void init();
    ID = offset("ID");
    BUILD = offset("BUILD");
    SCRATCH = offset("SCRATCH");
    STATUS = offset("STATUS");
    CAV_EN = offset("CAV_EN");
    POLICY = offset("POLICY");
    STALE_LIMIT = offset("STALE_LIMIT");
    SKEW_LIMIT = offset("SKEW_LIMIT");
    DEADLINE = offset("DEADLINE");
    DIGEST = offset("DIGEST");
    SWAP = offset("SWAP");
    ARM_STATUS = offset("ARM_STATUS");
    CRC_RESULT = offset("CRC_RESULT");
    DISARM_CAUSE = offset("DISARM_CAUSE");
    TRIP_HI = offset("TRIP_HI");
    TRIP_LO = offset("TRIP_LO");
    PERSIST = offset("PERSIST");
    TRIP_STATUS = offset("TRIP_STATUS");
    CLEAR_KEY = offset("CLEAR_KEY");
    CLEAR_MASK = offset("CLEAR_MASK");
    TRIP_FIFO_STAT = offset("TRIP_FIFO_STAT");
    TRIP_POP = offset("TRIP_POP");
    MAX_LATENCY = offset("MAX_LATENCY");
    IRQ_STATUS = offset("IRQ_STATUS");
    IRQ_ENABLE = offset("IRQ_ENABLE");
    IRQ_RAW = offset("IRQ_RAW");
    MODULE_FAULT = offset("MODULE_FAULT");
    BANK_ADDR = offset("BANK_ADDR");
    BANK_CMD = offset("BANK_CMD");
    BANK_STATUS = offset("BANK_STATUS");
    PM_CTRL = offset("PM_CTRL");
    PM_POST = offset("PM_POST");
    PM_STATUS = offset("PM_STATUS");
    DMA_ADDR_LO = offset("DMA_ADDR_LO");
    DMA_ADDR_HI = offset("DMA_ADDR_HI");
    DMA_CTRL = offset("DMA_CTRL");
    DMA_STATUS = offset("DMA_STATUS");
    TRIP_COUNT = offset("TRIP_COUNT");
    DEADLINE_MISS = offset("DEADLINE_MISS");
    FAULT_GAP = offset("FAULT_GAP");
    FAULT_ORDER = offset("FAULT_ORDER");
    FAULT_STALE = offset("FAULT_STALE");
    FAULT_FRAME = offset("FAULT_FRAME");
    MISSED_CAPTURE = offset("MISSED_CAPTURE");
    DROPPED = offset("DROPPED");
    EVAL_COUNT = offset("EVAL_COUNT");
    counters = {
      offset("ECC_CORR_WBANK"),
      offset("ECC_UNCORR_WBANK"),
      offset("ECC_CORR_HIST"),
      offset("ECC_UNCORR_HIST"),
      offset("ECC_CORR_PM"),
      offset("ECC_UNCORR_PM"),
      TRIP_COUNT,
      DEADLINE_MISS,
      FAULT_GAP,
      FAULT_ORDER,
      FAULT_STALE,
      FAULT_FRAME,
      MISSED_CAPTURE,
      DROPPED,
      EVAL_COUNT
    };
  endfunction

  // PER-CAVITY AND INDEXED REGISTERS
  static function int trip_rec(int n);
    return offset("TRIP_REC", n);
  endfunction
  static function int bank_data(int n);
    return offset("BANK_DATA", n);
  endfunction
  static function int fault_cav(int c);
    return offset("FAULT_CAV", c);
  endfunction
  static function int sat_cav(int c);
    return offset("SAT_CAV", c);
  endfunction
  static function int fault_cause(int c);
    return offset("FAULT_CAUSE", c);
  endfunction
  static function int refill(int c);
    return offset("REFILL", c);
  endfunction
  static function int score(int c);
    return offset("SCORE", c);
  endfunction
  static function int norm_off(int c, int j);
    return offset("NORM_OFF", 8 * c + j);
  endfunction
  static function int norm_scl(int c, int j);
    return offset("NORM_SCL", 8 * c + j);
  endfunction
  static function int cal_kf(int c);
    return offset("CAL_KF", c);
  endfunction
  static function int cal_kr(int c);
    return offset("CAL_KR", c);
  endfunction
  static function int cal_ku(int c);
    return offset("CAL_KU", c);
  endfunction
  static function int phi_ref(int c);
    return offset("PHI_REF", c);
  endfunction
  static function int bs_pd(int c);
    return offset("BS_PD", c);
  endfunction
  static function int bs_d(int c);
    return offset("BS_D", c);
  endfunction
  static function int bs_pr(int c);
    return offset("BS_PR", c);
  endfunction

  static function int bank_addr_value(int bank, int row, int word);
    return gq_bank_addr_value(bank, row, word);
  endfunction
endclass
