package bhm_trk_pkg;

  import bhm_pkg::*;

  localparam int INSNP_W = $clog2(INSNP_DEPTH);
  localparam int STAMP_W = 16;
  // pull answers in flight per slice. a credit can be used again six cycles after its answer is
  // issued, so eight keep one answer per cycle going through two cycles of output stall
  localparam int PD_SLOTS = 8;

  // tracker states
  typedef enum logic [3:0] {
    TS_FREE    = 4'd0,
    TS_ALLOC   = 4'd1,
    TS_WAIT    = 4'd2,
    TS_ISSUE   = 4'd3,
    TS_SNOOP   = 4'd4,
    TS_MEMWAIT = 4'd5,
    TS_REFRESH = 4'd6,
    TS_READY   = 4'd7,
    TS_QUAR    = 4'd8,
    TS_DRAIN   = 4'd9,
    TS_OWNING  = 4'd10,
    TS_OWN     = 4'd11,
    TS_FAILW   = 4'd12,
    TS_DONE    = 4'd13
  } trk_state_e;

  // write line handed to the buffers at allocation
  typedef struct packed {
    logic [WR_TRK_W-1:0] w;
    logic [PORT_W-1:0]   port;
    seq_t                seq;
    line_addr_t          addr;
    logic                snoop;
    logic                poison;
    logic                full;
    line_mask_t          strb;
    line_data_t          data;
  } wr_alloc_t;

  // table fields of a request taken from a queue head
  typedef struct packed {
    logic                snoop;
    timeout_t            timeout;
    seq_t                seq;
    logic                full;
    logic [RD_IDX_W-1:0] rd_idx;
    seq_t                point;
    logic                spec;
    logic                poison_fatal;
    logic                stale;
  } trk_alloc_t;

  // inbound snoop lookup
  typedef enum logic [1:0] {
    ILK_MISS = 2'd0,
    ILK_WAIT = 2'd1,
    ILK_HOLD = 2'd2
  } ilk_res_e;

  typedef struct packed {
    logic [INSNP_W-1:0] entry;
    isnp_type_e         kind;
    line_addr_t         addr;
  } ilk_req_t;

  typedef struct packed {
    logic [INSNP_W-1:0]  entry;
    ilk_res_e            res;
    logic                owning;
    logic [WR_TRK_W-1:0] w;
  } ilk_rsp_t;

  // pull answer command; a direct answer takes its line from the memory data of its cycle
  typedef struct packed {
    logic [RD_TRK_W-1:0] r;
    logic [PORT_W-1:0]   port;
    logic [RD_IDX_W-1:0] rd_idx;
    logic                refetch;
    axi_resp_e           resp;
    logic                direct;
  } pd_cmd_t;

  // memory write command inside bhm_own
  typedef enum logic [1:0] {
    MSRC_WBUF = 2'd0,
    MSRC_FBUF = 2'd1,
    MSRC_RBUF = 2'd2
  } mwr_src_e;

  typedef struct packed {
    trk_idx_t   trk;
    mwr_src_e   src;
    mwr_kind_e  kind;
    logic       urgent;
    logic       full;
    logic       held;
    logic       poison;
    line_addr_t addr;
  } mwr_cmd_t;

endpackage
