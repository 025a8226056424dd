package bhm_pkg;

  // block size
  localparam int NUM_PORTS = 4;
  localparam int NUM_SLICES = 4;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SLICE_W = $clog2(NUM_SLICES);

  // addresses and data
  localparam int ADDR_W = 48;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int PAGE_OFFSET_W = 12;
  localparam int PAGE_ADDR_W = ADDR_W - PAGE_OFFSET_W;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;

  // root-port AXI4 slaves
  localparam int AXI_ID_W = 8;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int REQ_ID_W = 16;
  localparam int AXUSER_W = REQ_ID_W + 4;
  localparam int RUSER_W = 1;
  localparam int BURST_LINES_MAX = 64;
  localparam int BURST_LINES_W = $clog2(BURST_LINES_MAX + 1);

  // per-port tables. BHM_LAYOUT_REDUCED gives the port group's layout size, because at full
  // size each of its units is past the flow's 40,000 cells
`ifdef BHM_LAYOUT_REDUCED
  localparam int ORD_DEPTH = 128;
  localparam int RD_LINES = 64;
  localparam int MAX_BURSTS = 16;
`else
  localparam int ORD_DEPTH = 256;
  localparam int RD_LINES = 256;
  localparam int MAX_BURSTS = 64;
`endif
  localparam int ORD_IDX_W = $clog2(ORD_DEPTH);
  localparam int SEQ_W = ORD_IDX_W + 1;
  localparam int RD_IDX_W = $clog2(RD_LINES);
  localparam int BURST_TAG_W = $clog2(MAX_BURSTS);
  localparam int NUM_CLASSES = 8;
  localparam int CLASS_W = $clog2(NUM_CLASSES);

  // slice trackers; read trackers take indices 0 to NUM_RD_TRK-1, write trackers follow
  localparam int NUM_RD_TRK = 128;
  localparam int NUM_WR_TRK = 64;
  localparam int NUM_TRK = NUM_RD_TRK + NUM_WR_TRK;
  localparam int TRK_W = 8;
  localparam int RD_TRK_W = 7;
  localparam int WR_TRK_W = 6;
  localparam int WR_TRK_RSV = 1;
  localparam int RD_TRK_RSV = 4;
  localparam int WR_TRK_CAP = 24;
  localparam int RD_TRK_CAP = 64;
  localparam int YIELD_LIMIT = 256;
  localparam int INSNP_DEPTH = 16;
  localparam int WCPL_DEPTH = 256;
  localparam int XQ_DEPTH = 4;

  // fabric
  localparam int GEN_W = 8;
  localparam int SNP_TAG_W = TRK_W + GEN_W;
  localparam int FAB_TAG_W = 8;
  localparam int RESP_BOUND = 1024;

  // memory masters
  localparam int MEM_ID_W = TRK_W;

  // registers
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int NUM_WINDOWS = 16;
  localparam int WIN_IDX_W = $clog2(NUM_WINDOWS);
  localparam int TIMEOUT_W = 10;
  localparam int TIMEOUT_MIN = 64;
  localparam int TIMEOUT_MAX = 512;
  localparam int CNT_W = 48;
  localparam int ERR_QUEUE_DEPTH = 32;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [DATA_W-1:0] line_data_t;
  typedef logic [STRB_W-1:0] line_mask_t;
  typedef logic [TRK_W-1:0] trk_idx_t;
  typedef logic [TIMEOUT_W-1:0] timeout_t;

  // axi encodings
  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // root-port attributes carried in AWUSER and ARUSER
  typedef struct packed {
    logic                poison;
    logic                ns;
    logic                ido;
    logic                ro;
    logic [REQ_ID_W-1:0] req_id;
  } axuser_t;

  // fabric encodings
  typedef enum logic [1:0] {
    SNP_SR  = 2'd0,
    SNP_SRI = 2'd1,
    SNP_SI  = 2'd2
  } snp_type_e;

  typedef enum logic [1:0] {
    CRESP_MISS     = 2'd0,
    CRESP_CLEAN    = 2'd1,
    CRESP_MODIFIED = 2'd2
  } cresp_e;

  typedef enum logic {
    ISNP_READ       = 1'b0,
    ISNP_INVALIDATE = 1'b1
  } isnp_type_e;

  typedef enum logic {
    IRESP_MISS     = 1'b0,
    IRESP_RELEASED = 1'b1
  } iresp_e;

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    trk_idx_t         trk;
  } snp_tag_t;

  typedef struct packed {
    snp_type_e  kind;
    line_addr_t addr;
    snp_tag_t   tag;
  } osnp_t;

  typedef struct packed {
    cresp_e   resp;
    snp_tag_t tag;
  } cresp_t;

  typedef struct packed {
    snp_tag_t   tag;
    line_data_t data;
    line_mask_t poison;
  } sdata_t;

  typedef struct packed {
    isnp_type_e           kind;
    line_addr_t           addr;
    logic [FAB_TAG_W-1:0] tag;
  } isnp_t;

  typedef struct packed {
    iresp_e               resp;
    logic [FAB_TAG_W-1:0] tag;
  } iresp_t;

  // configuration
  typedef enum logic [1:0] {
    ORD_STRICT = 2'd0,
    ORD_RO     = 2'd1,
    ORD_RO_IDO = 2'd2
  } ord_mode_e;

  typedef enum logic [1:0] {
    WIN_COHERENT = 2'd0,
    WIN_NONSNOOP = 2'd1,
    WIN_BLOCKED  = 2'd2
  } win_type_e;

  // base and limit are 4 KB page numbers, limit inclusive
  typedef struct packed {
    logic                   enable;
    win_type_e              kind;
    logic                   ns_honour;
    logic [PAGE_ADDR_W-1:0] base;
    logic [PAGE_ADDR_W-1:0] limit;
  } window_t;

  typedef struct packed {
    logic                      spec_en;
    logic                      poison_fatal;
    timeout_t                  timeout;
    logic                      drain_req;
    ord_mode_e [NUM_PORTS-1:0] ord_mode;
    window_t [NUM_WINDOWS-1:0] windows;
  } cfg_t;

  // port to ordering unit
  typedef struct packed {
    seq_t                     base;
    logic [BURST_LINES_W-1:0] lines;
    ord_mode_e                mode;
    logic                     ro;
    logic                     ido;
    logic [CLASS_W-1:0]       class_id;
    logic                     snoop;
  } ord_alloc_t;

  typedef struct packed {
    seq_t                     base;
    logic [BURST_LINES_W-1:0] lines;
    logic                     ok;
  } ord_bval_t;

  // class_head holds the oldest uncounted write of each class, or the tail when the class has none
  typedef struct packed {
    seq_t                   head;
    seq_t [NUM_CLASSES-1:0] class_head;
  } ord_heads_t;

  // port to slice requests
  typedef struct packed {
    logic [PORT_W-1:0] port;
    line_addr_t        addr;
    seq_t              seq;
    logic              snoop;
    logic              poison;
    timeout_t          timeout;
    line_mask_t        strb;
    line_data_t        data;
  } wline_t;

  // the fields of wline_t in two parts, in the same order, so that a write line is the
  // concatenation of its header and payload
  typedef struct packed {
    logic [PORT_W-1:0] port;
    line_addr_t        addr;
    seq_t              seq;
    logic              snoop;
    logic              poison;
    timeout_t          timeout;
  } wline_hdr_t;

  typedef struct packed {
    line_mask_t strb;
    line_data_t data;
  } wline_pay_t;

  // bytes of its line that a read line returns, lo to hi inclusive
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] lo;
    logic [LINE_OFFSET_W-1:0] hi;
  } byte_span_t;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    line_addr_t          addr;
    logic [RD_IDX_W-1:0] rd_idx;
    seq_t                point;
    logic                snoop;
    logic                spec;
    logic                stale;
    logic                poison_fatal;
    timeout_t            timeout;
    byte_span_t          bytes;
  } rline_t;

  // slice to port responses
  typedef struct packed {
    logic [PORT_W-1:0] port;
    seq_t              seq;
    axi_resp_e         resp;
  } wcpl_t;

  // the tracker of a read line, reported when the line is allocated in its slice
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [RD_IDX_W-1:0] rd_idx;
    logic [SLICE_W-1:0]  slice;
    trk_idx_t            trk;
  } place_t;

  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [RD_IDX_W-1:0] rd_idx;
    logic [SLICE_W-1:0]  slice;
    trk_idx_t            trk;
  } pull_t;

  // data and poison are zero on a refetch or an error code
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [RD_IDX_W-1:0] rd_idx;
    logic                refetch;
    axi_resp_e           resp;
    line_mask_t          poison;
    line_data_t          data;
  } pdata_t;

  // slice and ordering unit sideband
  typedef enum logic [1:0] {
    OEVT_OWNED  = 2'd0,
    OEVT_DONE   = 2'd1,
    OEVT_FAILED = 2'd2
  } own_evt_e;

  typedef struct packed {
    own_evt_e           kind;
    logic [PORT_W-1:0]  port;
    seq_t               seq;
    logic [SLICE_W-1:0] slice;
    trk_idx_t           trk;
  } own_evt_t;

  typedef enum logic {
    CMT_COMMIT = 1'b0,
    CMT_ABORT  = 1'b1
  } commit_e;

  typedef struct packed {
    commit_e            kind;
    logic [SLICE_W-1:0] slice;
    trk_idx_t           trk;
  } commit_t;

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    seq_t               seq;
    logic [SLICE_W-1:0] slice;
    trk_idx_t           trk;
  } rel_req_t;

  typedef struct packed {
    trk_idx_t trk;
    logic     granted;
  } rel_rsp_t;

  // port and read return unit
  typedef struct packed {
    logic [RD_IDX_W-1:0]    rd_idx;
    logic [AXI_ID_W-1:0]    id;
    logic [BURST_TAG_W-1:0] burst;
    logic                   last;
    seq_t                   point;
    logic                   ido;
    logic [CLASS_W-1:0]     class_id;
    logic                   local_only;
    axi_resp_e              resp;
  } rd_alloc_t;

  typedef struct packed {
    logic [RD_IDX_W-1:0]    rd_idx;
    logic [BURST_TAG_W-1:0] burst;
    logic                   last;
    axi_resp_e              resp;
    line_mask_t             poison;
    line_data_t             data;
  } rd_deliver_t;

  // slice-internal channels
  // spec: a memory read of the line leaves at the snoop's handshake
  typedef struct packed {
    trk_idx_t   trk;
    snp_type_e  kind;
    line_addr_t addr;
    timeout_t   timeout;
    logic       spec;
  } snp_req_t;

  typedef enum logic [2:0] {
    SRES_MISS     = 3'd0,
    SRES_CLEAN    = 3'd1,
    SRES_MODIFIED = 3'd2,
    SRES_TIMEOUT  = 3'd3,
    SRES_LATE_MOD = 3'd4
  } snp_res_e;

  typedef struct packed {
    trk_idx_t   trk;
    snp_res_e   kind;
    line_mask_t poison;
    line_data_t data;
  } snp_rsp_t;

  typedef struct packed {
    trk_idx_t   trk;
    line_addr_t addr;
  } mrd_req_t;

  typedef struct packed {
    trk_idx_t   trk;
    axi_resp_e  resp;
    line_mask_t poison;
    line_data_t data;
  } mrd_rsp_t;

  typedef enum logic {
    MWR_WRITEBACK = 1'b0,
    MWR_REFRESH   = 1'b1
  } mwr_kind_e;

  typedef struct packed {
    trk_idx_t   trk;
    mwr_kind_e  kind;
    logic       urgent;
    line_addr_t addr;
    line_mask_t strb;
    line_mask_t poison;
    line_data_t data;
  } mwr_req_t;

  typedef struct packed {
    trk_idx_t  trk;
    mwr_kind_e kind;
  } mwr_hs_t;

  typedef struct packed {
    trk_idx_t  trk;
    mwr_kind_e kind;
    axi_resp_e resp;
  } mwr_rsp_t;

  // error events
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_CROSS_4K   = 4'd1,
    ERR_FIXED_EXCL = 4'd2,
    ERR_WLAST      = 4'd3,
    ERR_DECODE     = 4'd4,
    ERR_WPOISON    = 4'd5,
    ERR_CLEAN_INV  = 4'd6,
    ERR_TIMEOUT    = 4'd7,
    ERR_STRAY      = 4'd8,
    ERR_MEM_SLVERR = 4'd9,
    ERR_MEM_DECERR = 4'd10,
    ERR_RPOISON    = 4'd11,
    ERR_REFRESH    = 4'd12,
    ERR_ILLEGAL    = 4'd13
  } err_code_e;

  localparam int NUM_ERR_CODES = 14;

  typedef enum logic {
    ESRC_PORT  = 1'b0,
    ESRC_SLICE = 1'b1
  } err_src_e;

  typedef struct packed {
    err_code_e           code;
    logic                fatal;
    err_src_e            src;
    logic [1:0]          unit;
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
  } err_evt_t;

  // performance events, one cycle each
  typedef struct packed {
    logic rd_line;
    logic wr_line;
    logic rd_burst;
    logic wr_burst;
  } port_perf_t;

  typedef struct packed {
    logic [2:0] snoop;
    logic [2:0] cresp;
    logic       insnp;
    logic       release_done;
    logic       stall;
    logic       refetch;
    logic       replay;
    logic       timeout;
  } slice_perf_t;

  // byte mask of a span
  function automatic line_mask_t span_mask(byte_span_t span);
    line_mask_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[b] = LINE_OFFSET_W'(b) >= span.lo && LINE_OFFSET_W'(b) <= span.hi;
    end
    return mask;
  endfunction

  // slice select: xor fold of the line address, so consecutive lines rotate through the slices
  function automatic logic [SLICE_W-1:0] slice_of(line_addr_t addr);
    logic [SLICE_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < 16; i++) begin
      fold ^= addr[i*SLICE_W+:SLICE_W];
    end
    return fold;
  endfunction

  // requester class: xor fold of the requester ID
  function automatic logic [CLASS_W-1:0] class_of(logic [REQ_ID_W-1:0] req_id);
    logic [CLASS_W-1:0] fold;
    fold = '0;
    for (int i = 0; i * CLASS_W < REQ_ID_W; i++) begin
      for (int b = 0; b < CLASS_W; b++) begin
        if (i * CLASS_W + b < REQ_ID_W) fold[b] ^= req_id[i*CLASS_W+b];
      end
    end
    return fold;
  endfunction

  // a is older than b, both within one ordering window of each other
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = b - a;
    return diff != '0 && (!diff[SEQ_W-1] || diff[SEQ_W-2:0] == '0);
  endfunction

endpackage
