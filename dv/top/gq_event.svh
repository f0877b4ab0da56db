typedef enum int {  // the order the model takes events of one cycle in
  EV_READ   = 0,
  EV_SWAP   = 1,
  EV_BANK   = 2,
  EV_TICK   = 3,
  EV_WRITE  = 4,
  EV_SAMPLE = 5,
  EV_FRAME  = 6,
  EV_ERROR  = 7,
  EV_MISS   = 8
} gq_event_kind_e;

class gq_event;
  gq_event_kind_e       kind;
  longint               cycle;
  int                   order;  // arrival, to keep the sort stable
  int                   addr;
  int                   data;
  bit                   pslverr;
  bit             [3:0] strb;
  int                   cav;
  int                   seq;
  int                   iq                                         [6];
  longint               tm_time;

  function new(gq_event_kind_e kind, longint cycle);
    this.kind  = kind;
    this.cycle = cycle;
  endfunction

  function bit precedes(gq_event other);
    if (cycle != other.cycle) return cycle < other.cycle;
    if (kind != other.kind) return kind < other.kind;
    return order < other.order;
  endfunction
endclass
