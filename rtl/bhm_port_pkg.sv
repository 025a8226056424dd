package bhm_port_pkg;

  import bhm_pkg::*;

  localparam int PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;
  localparam int BURST_BYTES_W = AXI_LEN_W + LINE_OFFSET_W + 1;
  localparam int BEATS_W = AXI_LEN_W + 1;
  localparam int MAX_SIZE = LINE_OFFSET_W;
  localparam int FIXED_BEATS_MAX = 16;
  localparam int STASH_SLOTS = 2;
  localparam int STASH_W = $clog2(STASH_SLOTS);

  typedef logic [PAGE_OFFSET_W-1:0] page_off_t;
  typedef logic [PAGE_LINE_W-1:0] page_line_t;
  typedef logic [PAGE_ADDR_W-1:0] page_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [BURST_TAG_W-1:0] burst_tag_t;
  typedef logic [BURST_LINES_W-1:0] line_count_t;
  typedef logic [BEATS_W-1:0] beat_count_t;
  typedef logic [STASH_W-1:0] stash_idx_t;

  // request as taken at the handshake, with the modes sampled there
  typedef struct packed {
    axi_id_t               id;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [AXI_SIZE_W-1:0] size;
    logic [1:0]            burst;
    logic                  lock;
    axuser_t               user;
    ord_mode_e             mode;
    logic                  poison_fatal;
    timeout_t              timeout;
  } ax_req_t;

  // burst shape; a wrap that starts inside a line of a larger container comes back to that
  // line with its last beats (revisit)
  typedef struct packed {
    logic        illegal;
    logic        cross_4k;
    page_off_t   wrap_mask;
    line_count_t lines;
    logic        revisit;
  } ax_shape_t;

  // window lookup result
  typedef struct packed {
    logic               hit;
    win_type_e          kind;
    logic               ns_honour;
    logic [SLICE_W-1:0] slice_base;
  } win_res_t;

  // write burst context, from AW acceptance to the W gatherer
  typedef struct packed {
    burst_tag_t            tag;
    logic                  failed;
    seq_t                  base;
    line_count_t           lines;
    page_t                 page;
    page_off_t             start;
    logic [AXI_SIZE_W-1:0] size;
    page_off_t             wrap_mask;
    logic                  revisit;
    logic [AXI_LEN_W-1:0]  len;
    logic                  snoop;
    logic                  poison;
    timeout_t              timeout;
    logic [SLICE_W-1:0]    slice_base;
    axi_id_t               id;
  } wctx_t;

  // gathered write line on its way to the crossbar
  typedef struct packed {
    burst_tag_t         tag;
    logic [SLICE_W-1:0] slice;
    wline_t             line;
  } wline_entry_t;

  // read line waiting for its crossbar credit
  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic               ido;
    logic [CLASS_W-1:0] class_id;
    seq_t               point;
    rline_t             line;
  } rline_entry_t;

  // R beat state of one read burst. a revisit burst keeps its start line in a stash entry for
  // the beats after the wrap
  typedef struct packed {
    axi_id_t               id;
    logic                  failed;
    page_off_t             offset;
    logic [AXI_SIZE_W-1:0] size;
    page_off_t             wrap_mask;
    beat_count_t           beats;
    logic                  revisit;
    stash_idx_t            stash;
  } rstate_t;

  // byte lanes of a beat at offset within a line
  function automatic line_mask_t lane_mask(logic [LINE_OFFSET_W-1:0] offset,
                                           logic [AXI_SIZE_W-1:0] size);
    line_mask_t                     mask;
    logic       [LINE_OFFSET_W-1:0] keep;
    keep = ~((LINE_OFFSET_W'(1) << size) - 1'b1);
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[lane] = ((LINE_OFFSET_W'(lane) & keep) == (offset & keep)) &&
                   (LINE_OFFSET_W'(lane) >= offset);
    end
    return mask;
  endfunction

  // page offset of the next beat; a zero wrap mask marks a FIXED burst
  function automatic page_off_t next_offset(page_off_t offset, logic [AXI_SIZE_W-1:0] size,
                                            page_off_t wrap_mask);
    page_off_t aligned;
    page_off_t step;
    aligned = offset & ~((PAGE_OFFSET_W'(1) << size) - 1'b1);
    step    = aligned + (PAGE_OFFSET_W'(1) << size);
    if (wrap_mask == '0) begin
      return offset;
    end
    return (aligned & ~wrap_mask) | (step & wrap_mask);
  endfunction

  function automatic logic [SLICE_W-1:0] line_fold(page_line_t line);
    logic [SLICE_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < PAGE_LINE_W / SLICE_W; i++) begin
      fold ^= line[i*SLICE_W+:SLICE_W];
    end
    return fold;
  endfunction

  // shape of a burst from its AXI fields
  function automatic ax_shape_t burst_shape(page_off_t start, logic [AXI_LEN_W-1:0] len,
                                            logic [AXI_SIZE_W-1:0] size, logic [1:0] burst);
    ax_shape_t                                    shape;
    logic       [              BURST_BYTES_W-1:0] total;
    logic       [BURST_BYTES_W-LINE_OFFSET_W-1:0] last_line;
    page_off_t                                    aligned;
    page_line_t                                   first_line;
    logic                                         len_wrap_ok;

    aligned = start & ~((PAGE_OFFSET_W'(1) << size) - 1'b1);
    total = BURST_BYTES_W'({1'b0, len} + 1'b1) << size;
    last_line   = (BURST_BYTES_W - LINE_OFFSET_W)'((BURST_BYTES_W'(aligned) + total - 1'b1) >>
                                                  LINE_OFFSET_W);
    first_line = start[PAGE_OFFSET_W-1:LINE_OFFSET_W];
    len_wrap_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);

    shape.illegal  = (int'(size) > MAX_SIZE) || (burst == 2'd3) ||
                     (burst == BURST_WRAP && (!len_wrap_ok || start != aligned)) ||
                     (burst == BURST_FIXED && int'(len) >= FIXED_BEATS_MAX);
    shape.cross_4k = (burst == BURST_INCR) &&
                     (last_line[BURST_BYTES_W-LINE_OFFSET_W-1:PAGE_LINE_W] != '0);
    shape.revisit = 1'b0;
    unique case (burst)
      BURST_FIXED: begin
        shape.wrap_mask = '0;
        shape.lines     = BURST_LINES_W'(1);
      end
      BURST_WRAP: begin
        shape.wrap_mask = PAGE_OFFSET_W'(total - 1'b1);
        if (total > BURST_BYTES_W'(LINE_BYTES)) begin
          shape.revisit = start[LINE_OFFSET_W-1:0] != '0;
          shape.lines   = BURST_LINES_W'(total >> LINE_OFFSET_W);
        end else begin
          shape.lines = BURST_LINES_W'(1);
        end
      end
      default: begin
        shape.wrap_mask = '1;
        shape.lines     = BURST_LINES_W'(last_line[PAGE_LINE_W-1:0] - first_line) + 1'b1;
      end
    endcase
    return shape;
  endfunction

  // first byte of the first line and last byte of the last line that a read burst returns. every
  // line of a wrap container larger than a line is returned whole
  function automatic byte_span_t burst_span(logic [LINE_OFFSET_W-1:0] start,
                                            logic [AXI_LEN_W-1:0] len, logic [AXI_SIZE_W-1:0] size,
                                            logic [1:0] burst);
    byte_span_t                     span;
    logic       [BURST_BYTES_W-1:0] total;
    logic       [LINE_OFFSET_W-1:0] container;
    logic       [LINE_OFFSET_W-1:0] extent;

    total     = BURST_BYTES_W'({1'b0, len} + 1'b1) << size;
    container = (LINE_OFFSET_W'(1) << size) - 1'b1;
    extent    = LINE_OFFSET_W'(total - 1'b1);
    span.lo   = start;
    unique case (burst)
      BURST_FIXED: begin
        span.hi = start | container;
      end
      BURST_WRAP: begin
        if (total > BURST_BYTES_W'(LINE_BYTES)) begin
          span.lo = '0;
          span.hi = '1;
        end else begin
          span.lo = start & ~extent;
          span.hi = start | extent;
        end
      end
      default: begin
        span.hi = (start & ~container) + extent;
      end
    endcase
    return span;
  endfunction

  // first failing check of a request; a poisoned write under the forward policy passes
  // with ERR_WPOISON and is still performed
  function automatic err_code_e burst_check(logic illegal, logic cross_4k, logic hit,
                                            win_type_e kind, logic [1:0] burst, logic lock,
                                            logic poisoned_write);
    if (illegal) return ERR_ILLEGAL;
    if (cross_4k) return ERR_CROSS_4K;
    if (!hit || (kind != WIN_COHERENT && kind != WIN_NONSNOOP)) return ERR_DECODE;
    if (kind == WIN_COHERENT && (burst == BURST_FIXED || lock)) return ERR_FIXED_EXCL;
    if (poisoned_write) return ERR_WPOISON;
    return ERR_NONE;
  endfunction

  function automatic axi_resp_e error_resp(err_code_e code);
    return (code == ERR_DECODE) ? RESP_DECERR : RESP_SLVERR;
  endfunction

  // index of the lowest set bit, as a tree of pairwise picks
  function automatic logic [BURST_TAG_W-1:0] first_set(logic [MAX_BURSTS-1:0] req);
    logic [MAX_BURSTS-1:0]                  valid;
    logic [MAX_BURSTS-1:0][BURST_TAG_W-1:0] index;
    valid = req;
    index = '0;
    for (int level = 0; level < BURST_TAG_W; level++) begin
      for (int n = 0; n < (MAX_BURSTS >> (level + 1)); n++) begin
        index[n] = valid[2*n] ? index[2*n] : (index[2*n+1] | (BURST_TAG_W'(1) << level));
        valid[n] = valid[2*n] || valid[2*n+1];
      end
    end
    return index[0];
  endfunction

  // lowest set bit at or above start, else the lowest set bit
  function automatic logic [BURST_TAG_W-1:0] pick_from(logic [MAX_BURSTS-1:0] req,
                                                       logic [BURST_TAG_W-1:0] start);
    logic [MAX_BURSTS-1:0] upper;
    for (int i = 0; i < MAX_BURSTS; i++) begin
      upper[i] = req[i] && (BURST_TAG_W'(i) >= start);
    end
    return first_set((upper != '0) ? upper : req);
  endfunction

endpackage
