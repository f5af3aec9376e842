    // load-store unit records, for a parameter list that declares NUM_SLOTS, L1_SETS, L1_WAYS,
    // NUM_MSHRS and MSHR_TARGETS after including gzws_types.svh
    localparam int SLOT_W = $clog2(NUM_SLOTS),
    localparam int SET_W = $clog2(L1_SETS),
    localparam int WAY_W = (L1_WAYS > 1) ? $clog2(L1_WAYS) : 1,
    localparam int MSHR_W = $clog2(NUM_MSHRS),
    localparam int TARGET_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1,
    localparam int TARGET_COUNT_W = $clog2(MSHR_TARGETS + 1),
    localparam int OFFSET_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1,
    localparam int LINE_W = gzws_pkg::DATA_W - 2 - $clog2(NUM_LANES),
    localparam int LINE_TAG_W = LINE_W - SET_W,
    localparam type slot_t = logic [SLOT_W-1:0],
    localparam type set_t = logic [SET_W-1:0],
    localparam type way_t = logic [WAY_W-1:0],
    localparam type mshr_t = logic [MSHR_W-1:0],
    localparam type target_index_t = logic [TARGET_W-1:0],
    localparam type target_count_t = logic [TARGET_COUNT_W-1:0],
    localparam type line_t = logic [LINE_W-1:0],
    localparam type line_tag_t = logic [LINE_TAG_W-1:0],
    localparam type offset_t = logic [OFFSET_W-1:0],
    localparam type lane_offsets_t = logic [NUM_LANES-1:0][OFFSET_W-1:0],
    localparam type lane_lines_t = logic [NUM_LANES-1:0][LINE_W-1:0],

    // memory port
    localparam type mem_request_t = struct packed {
      logic       write;
      line_t      line;
      mshr_t      mshr;
      lanes_t     word_mask;
      lane_data_t data;
    },

    localparam type mem_response_t = struct packed {
      logic       write;
      mshr_t      mshr;
      logic       error;
      lane_data_t data;
    },

    // slot fields written at acceptance
    localparam type slot_entry_t = struct packed {
      tag_t                  tag;
      gzws_lsu_pkg::lsu_op_e op;
      lanes_t                lane_valid;
      lane_rows_t            lane_row;
    },

    // addressed sub-warp, from B to C
    localparam type lsu_subwarp_t = struct packed {
      slot_t                 slot;
      gzws_lsu_pkg::lsu_op_e op;
      lanes_t                lane_valid;
      lane_lines_t           lane_line;
      lane_offsets_t         lane_offset;
      lane_data_t            store_data;
    },

    // line access, from C to T; words and word_mask are the store's, by word of the line
    localparam type access_t = struct packed {
      slot_t      slot;
      logic       write;
      logic       last;
      line_t      line;
      lanes_t     lanes;
      lanes_t     word_mask;
      lane_data_t words;
    },

    // lanes of one slot waiting on or served with one line
    localparam type target_t = struct packed {
      slot_t  slot;
      lanes_t lanes;
    },

    localparam type mshr_alloc_t = struct packed {
      mshr_t   index;
      line_t   line;
      way_t    way;
      target_t target;
    },

    // data-array request in D; columns selects the columns written, and serve_words sends
    // words rather than the array output to S
    localparam type data_request_t = struct packed {
      logic       access;
      logic       write;
      set_t       set;
      way_t       way;
      lanes_t     columns;
      lane_data_t words;
      logic       serve;
      logic       serve_words;
      target_t    target;
    },

    // line data for the lanes of one target, into S
    localparam type serve_t = struct packed {
      target_t    target;
      lane_data_t line_data;
    }
