package bhm_tb_pkg;

  import "DPI-C" function void m_init(input int seed);
  import "DPI-C" function void m_set_time(input longint t);
  import "DPI-C" function void m_set_window(input int idx, input int enable, input int kind,
                                            input int ns_honour, input longint base,
                                            input longint limit);
  import "DPI-C" function void m_set_mode(input int port, input int mode);
  import "DPI-C" function void m_set_policy(input int fatal);
  import "DPI-C" function int m_errors();
  import "DPI-C" function int m_slice_of(input longint line);
  import "DPI-C" function void m_reset();
  import "DPI-C" function int m_aw(input int port, input int id, input longint addr, input int len,
                                   input int size, input int kind, input int lock, input int user);
  import "DPI-C" function void m_gen_beat(input longint addr, input int size,
                                          output bit [511:0] data);
  import "DPI-C" function void m_wlast_fault(input int handle);
  import "DPI-C" function void m_w_beat(input int port, input bit [511:0] data,
                                        input longint strb, input int last);
  import "DPI-C" function int m_ar(input int port, input int id, input longint addr, input int len,
                                   input int size, input int kind, input int lock, input int user);
  import "DPI-C" function void m_b(input int port, input int id, input int resp);
  import "DPI-C" function void m_r_beat(input int port, input int id, input bit [511:0] data,
                                        input int resp, input int ruser, input int last);
  import "DPI-C" function void m_mem_read(input int slice, input longint line,
                                          output bit [511:0] data, output longint poison);
  import "DPI-C" function void m_mem_write(input int slice, input longint line,
                                           input bit [511:0] data, input longint strb,
                                           input longint poison);
  import "DPI-C" function void m_mem_error(input longint line, input int code, input int is_write);
  import "DPI-C" function longint m_line_writes(input longint line);
  import "DPI-C" function int m_mem_current(input longint line);
  import "DPI-C" function void m_line_value(input longint line, output bit [511:0] data);
  import "DPI-C" function int m_osnp(input int slice, input int kind, input longint line,
                                     output bit [511:0] data, output longint poison);
  import "DPI-C" function void m_own_answer(input longint line, input longint t);
  import "DPI-C" function void m_isnp_answer(input longint line, input int resp);
  import "DPI-C" function int m_agent_access(input int agent, input longint line, input int op);
  import "DPI-C" function int m_isnp_probe(input longint line);
  import "DPI-C" function int m_overdue(input longint limit);
  import "DPI-C" function int m_outstanding();
  import "DPI-C" function void m_final();
  import "DPI-C" function void m_fail(input string msg);
  import "DPI-C" function int m_reg(input string name, input int n);
  import "DPI-C" function void m_record(input int info, input longint addr);
  import "DPI-C" function void m_first_record(input int info, input longint addr);
  import "DPI-C" function int m_records_expected(input int code);
  import "DPI-C" function void m_records_final(input int overflow);
  import "DPI-C" function int m_last_writer(input longint line);

  localparam int NPORT = 4;
  localparam int NSLICE = 4;
  localparam int NAGENT = 8;

  // access codes of m_agent_access
  localparam int ACC_DONE = 0;
  localparam int ACC_NEED_READ = 1;
  localparam int ACC_NEED_INV = 2;
  localparam int ACC_BUSY = 3;

  localparam int OP_LOAD = 0;
  localparam int OP_STORE = 1;
  localparam int OP_EVICT = 2;

  // fabric faults, at most one per outbound snoop
  localparam int F_NONE = 0;
  localparam int F_CLEAN_INV = 1;
  localparam int F_DUPLICATE = 2;
  localparam int F_MISSING = 3;
  localparam int F_LATE = 4;
  localparam int F_STRAY = 5;
  localparam int F_STRAY_DATA = 6;
  localparam int F_NO_DATA = 7;
  localparam int F_POISON = 8;
  localparam int F_KINDS = 9;

  // memory errors queued by a test, each taken by the first access of its kind on any slice
  localparam int MEM_READ = 0;
  localparam int MEM_WRITEBACK = 1;
  localparam int MEM_REFRESH = 2;

  typedef struct {
    int kind;
    int code;
  } mem_fault_t;

  mem_fault_t mem_faults_queued[$];

  // streams of bhm_tb_rng
  localparam int RNG_FABRIC = 1;
  localparam int RNG_AGENT = 16;
  localparam int RNG_MEMORY = 32;
  localparam int RNG_MASTER = 48;

  // Every process that draws outside the test sequence keeps a generator of its own, seeded from
  // +seed and its stream. Verilator gives all such processes one shared generator, so their draws
  // would follow the order in which the scheduler runs them, and that order changes between the
  // test and coverage builds.
  class bhm_tb_rng;
    bit [63:0] state;

    function new(int stream);
      int seed = 1;
      void'($value$plusargs("seed=%d", seed));
      state = {32'(seed), 32'(stream)};
    endfunction

    // splitmix64, upper half
    function int unsigned next();
      bit [63:0] z;
      state += 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      z = z ^ (z >> 31);
      return z[63:32];
    endfunction

    function bit chance(int percent);
      return percent > 0 && (next() % 100) < percent;
    endfunction
  endclass

  // address map used by the tests
  localparam longint COH_BASE = 64'h1000_0000;
  localparam longint NS_BASE = 64'h2000_0000;
  localparam longint BLK_BASE = 64'h3000_0000;
  localparam longint NSH_BASE = 64'h4000_0000;
  localparam longint UNMAPPED_BASE = 64'h5000_0000;

  typedef struct {
    bit          write;
    int          id;
    longint      addr;
    int          len;
    int          size;
    int          burst;
    bit          lock;
    int          user;
    bit          partial;
    // 1: WLAST on the first beat (or on none for one beat), 2: WLAST on no beat
    bit [1:0]    bad_last;
  } req_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } wbeat_t;

  // running counts of one port's write or read stream, sampled at both ends of a measurement
  typedef struct {
    longint lines;
    longint bursts;
    longint addr_wait;
    longint data_wait;
    longint latency_sum;
    longint latency_count;
  } perf_sample_t;

  function automatic int user_of(int req_id, bit ro, bit ido, bit ns, bit poison);
    return (int'(poison) << 19) | (int'(ns) << 18) | (int'(ido) << 17) | (int'(ro) << 16) |
           (req_id & 32'hffff);
  endfunction

  function automatic longint beat_address(longint addr, int size, int len, int kind, int beat);
    longint bytes = longint'(1) << size;
    longint aligned = addr & ~(bytes - 1);
    longint total = bytes * (len + 1);
    longint lower = addr & ~(total - 1);
    longint a;
    if (kind == 0 || beat == 0) return addr;
    a = aligned + beat * bytes;
    if (kind == 2 && a >= lower + total) a -= total;
    return a;
  endfunction

  function automatic bit [63:0] lanes_of(longint a, int size);
    longint bytes = longint'(1) << size;
    longint aligned = a & ~(bytes - 1);
    bit [63:0] lanes = '0;
    for (longint x = a; x < aligned + bytes; x++) lanes[x%64] = 1'b1;
    return lanes;
  endfunction

endpackage
