class gq_apb_step;
  bit     write;
  int     addr;
  int     data;  // write data, or the value a read must return under mask
  int     mask;
  bit     error;  // pslverr the specification gives
  int     rdata;
  bit     pslverr;
  bit     completed;
  longint setup;
  longint done;
  int     waits;

  function new(bit write, int addr, int data, int mask, bit error);
    this.write = write;
    this.addr  = addr;
    this.data  = data;
    this.mask  = mask;
    this.error = error;
  endfunction
endclass
