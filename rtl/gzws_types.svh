    // sized records, for the end of a parameter list that declares NUM_WARPS, WARP_WIDTH,
    // NUM_LANES and NUM_REGS
    localparam int ROWS = WARP_WIDTH / NUM_LANES,
    localparam int WARP_W = $clog2(NUM_WARPS),
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int REG_W = $clog2(NUM_REGS),
    localparam int COUNT_W = $clog2(ROWS + 1),
    localparam int THREAD_COUNT_W = $clog2(WARP_WIDTH + 1),
    localparam int WG_SIZE_W = $clog2(NUM_WARPS + 1),
    localparam type warp_t = logic [WARP_W-1:0],
    localparam type reg_t = logic [REG_W-1:0],
    localparam type row_t = logic [ROW_W-1:0],
    localparam type mask_t = logic [WARP_WIDTH-1:0],
    localparam type lanes_t = logic [NUM_LANES-1:0],
    localparam type count_t = logic [COUNT_W-1:0],
    localparam type lane_rows_t = logic [NUM_LANES-1:0][ROW_W-1:0],
    localparam type lane_data_t = logic [NUM_LANES-1:0][gzws_pkg::DATA_W-1:0],

    // decoded instruction
    localparam type instr_t = struct packed {
      gzws_pkg::pc_t                    pc;
      gzws_pkg::unit_e                  unit;
      logic [gzws_pkg::OPCODE_W-1:0]    opcode;
      logic [gzws_pkg::NUM_SOURCES-1:0] src_valid;
      reg_t [gzws_pkg::NUM_SOURCES-1:0] src_reg;
      logic                             dst_valid;
      reg_t                             dst_reg;
      gzws_pkg::data_t                  imm;
      logic                             branch;
      gzws_pkg::pc_t                    target;
      gzws_pkg::pc_t                    rpc;
    },

    // fetch interface
    localparam type fetch_instr_t = struct packed {
      warp_t  warp;
      instr_t instr;
    },

    localparam type fetch_ctrl_t = struct packed {
      warp_t                warp;
      gzws_pkg::fetch_cmd_e cmd;
      gzws_pkg::pc_t        pc;
    },

    // launch interface
    localparam type launch_header_t = struct packed {
      gzws_pkg::pc_t             pc;
      logic [THREAD_COUNT_W-1:0] thread_count;
      warp_t                     workgroup;
      logic [WG_SIZE_W-1:0]      workgroup_size;
    },

    localparam type launch_regs_t = struct packed {
      reg_t       register_index;
      row_t       row;
      lane_data_t data;
    },

    localparam type launch_beat_t = struct packed {
      logic           header;
      logic           last;
      launch_header_t header_fields;
      launch_regs_t   register_fields;
    },

    // dispatch and writeback interface
    localparam type tag_t = struct packed {
      warp_t warp;
      reg_t  dst_reg;
      logic  dst_valid;
      logic  branch;
    },

    localparam type dispatch_t = struct packed {
      logic [gzws_pkg::OPCODE_W-1:0]          opcode;
      gzws_pkg::data_t                        imm;
      gzws_pkg::pc_t                          pc;
      tag_t                                   tag;
      lanes_t                                 lane_valid;
      lane_rows_t                             lane_row;
      lane_data_t [gzws_pkg::NUM_SOURCES-1:0] operand;
    },

    localparam type writeback_t = struct packed {
      tag_t       tag;
      lanes_t     lane_valid;
      lane_rows_t lane_row;
      lane_data_t data;
      logic       write;
      lanes_t     taken;
    },

    localparam type done_t = struct packed {
      warp_t warp;
      warp_t workgroup;
      logic  trapped;
    },

    // internal records
    localparam type issue_t = struct packed {
      warp_t  warp;
      instr_t instr;
      mask_t  mask;
      count_t count;
    },

    localparam type warp_start_t = struct packed {
      warp_t                warp;
      gzws_pkg::pc_t        pc;
      mask_t                mask;
      warp_t                workgroup;
      logic [WG_SIZE_W-1:0] workgroup_size;
    },

    localparam type launch_write_t = struct packed {
      warp_t      warp;
      reg_t       register_index;
      row_t       row;
      lane_data_t data;
    },

    localparam type subwarp_t = struct packed {
      warp_t                            warp;
      gzws_pkg::unit_e                  unit;
      logic [gzws_pkg::OPCODE_W-1:0]    opcode;
      gzws_pkg::data_t                  imm;
      gzws_pkg::pc_t                    pc;
      tag_t                             tag;
      logic [gzws_pkg::NUM_SOURCES-1:0] src_valid;
      reg_t [gzws_pkg::NUM_SOURCES-1:0] src_reg;
      lanes_t                           lane_valid;
      lane_rows_t                       lane_row;
    },

    localparam type source_read_t = struct packed {
      logic  valid;
      warp_t warp;
      reg_t  register_index;
    },

    localparam type release_t = struct packed {
      warp_t warp;
      reg_t  register_index;
      logic  write;
    },

    localparam type branch_record_t = struct packed {
      warp_t      warp;
      lanes_t     lane_valid;
      lane_rows_t lane_row;
      lanes_t     taken;
    },

    localparam type trap_t = struct packed {
      gzws_pkg::trap_cause_e cause;
      warp_t                 warp;
      gzws_pkg::pc_t         pc;
    }
