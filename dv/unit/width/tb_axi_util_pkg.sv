// AXI4 burst arithmetic for testbench models, written from the protocol rules.
package tb_axi_util_pkg;

  localparam int unsigned BurstFixed = 0;
  localparam int unsigned BurstIncr = 1;
  localparam int unsigned BurstWrap = 2;

  // Every process draws from a generator of its own, which the simulator seeds alike in every
  // run. A process that draws seeds its generator from +seed=N and its own name.
  function automatic void seed_process(string name);
    int unsigned seed = 1;
    int unsigned hash = 0;
    void'($value$plusargs("seed=%d", seed));
    foreach (name[i]) hash = hash * 31 + int'(name[i]);
    process::self().srandom(int'((seed * 32'd1_000_003) ^ hash));
  endfunction

  // Contents of memory never written, the same for every model
  function automatic byte unsigned initial_byte(longint unsigned addr);
    return byte'((addr * 37) ^ (addr >> 7) ^ 8'h5a);
  endfunction

  // Address of beat n of a burst
  function automatic longint unsigned beat_addr(longint unsigned start, int size, int len,
                                                int burst, int n);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = (start / bytes) * bytes;
    longint unsigned span = bytes * (len + 1);
    longint unsigned boundary = (start / span) * span;
    longint unsigned addr;
    if (burst == BurstFixed) return start;
    if (n == 0) return start;
    addr = aligned + n * bytes;
    if (burst == BurstWrap && addr >= boundary + span) addr -= span;
    return addr;
  endfunction

  // Bytes that beat n carries: from its address to the end of its size container
  function automatic void beat_bytes(longint unsigned start, int size, int len, int burst, int n,
                                     output longint unsigned first, output longint unsigned last);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned addr = beat_addr(start, size, len, burst, n);
    first = addr;
    last = (addr / bytes) * bytes + bytes - 1;
  endfunction

  // A burst must stay inside one 4 KB page
  function automatic bit crosses_page(longint unsigned start, int size, int len, int burst);
    longint unsigned first;
    longint unsigned last;
    if (burst != BurstIncr) return 0;
    beat_bytes(start, size, len, burst, len, first, last);
    return (start >> 12) != (last >> 12);
  endfunction

endpackage
