// Shared types, codes and register map of the block-table translation unit
package tkv_xlate_pkg;

  // Build parameter defaults
  localparam int unsigned TKV_XL_NUM_PORTS_DEFAULT = 8;
  localparam int unsigned TKV_XL_TAG_W_DEFAULT = 8;
  localparam int unsigned TKV_XL_SEQ_W_DEFAULT = 8;
  localparam int unsigned TKV_XL_BLOCK_W_DEFAULT = 16;
  localparam int unsigned TKV_XL_TLB_SETS_DEFAULT = 64;
  localparam int unsigned TKV_XL_TLB_WAYS_DEFAULT = 4;
  localparam int unsigned TKV_XL_NUM_MSHR_DEFAULT = 8;
  localparam int unsigned TKV_XL_RSP_DEPTH_DEFAULT = 8;
  localparam int unsigned TKV_XL_ADDR_W_DEFAULT = 40;
  localparam int unsigned TKV_XL_GEN_W_DEFAULT = 4;

  // Build parameter ranges
  localparam int unsigned TKV_XL_NUM_PORTS_MAX = 8;
  localparam int unsigned TKV_XL_TAG_W_MAX = 16;
  localparam int unsigned TKV_XL_SEQ_W_MIN = 4;
  localparam int unsigned TKV_XL_SEQ_W_MAX = 10;
  localparam int unsigned TKV_XL_BLOCK_W_MIN = 8;
  localparam int unsigned TKV_XL_BLOCK_W_MAX = 20;
  localparam int unsigned TKV_XL_TLB_SETS_MIN = 16;
  localparam int unsigned TKV_XL_TLB_SETS_MAX = 256;
  localparam int unsigned TKV_XL_TLB_WAYS_MAX = 4;
  localparam int unsigned TKV_XL_NUM_MSHR_MIN = 2;
  localparam int unsigned TKV_XL_NUM_MSHR_MAX = 16;
  localparam int unsigned TKV_XL_RSP_DEPTH_MIN = 4;
  localparam int unsigned TKV_XL_RSP_DEPTH_MAX = 16;
  localparam int unsigned TKV_XL_ADDR_W_MIN = 32;
  localparam int unsigned TKV_XL_ADDR_W_MAX = 48;
  localparam int unsigned TKV_XL_GEN_W_MIN = 2;
  localparam int unsigned TKV_XL_GEN_W_MAX = 4;

  // Widths fixed in every build
  localparam int unsigned TKV_XL_PAGE_W = 20;
  localparam int unsigned TKV_XL_AXI_DATA_W = 64;
  localparam int unsigned TKV_XL_AXI_ID_W = 4;
  localparam int unsigned TKV_XL_AXI_LEN_W = 8;
  localparam int unsigned TKV_XL_AXI_SIZE_W = 3;
  localparam int unsigned TKV_XL_AXI_BURST_W = 2;
  localparam int unsigned TKV_XL_AXI_RESP_W = 2;
  localparam int unsigned TKV_XL_AXI_CACHE_W = 4;
  localparam int unsigned TKV_XL_AXI_PROT_W = 3;
  localparam int unsigned TKV_XL_STATUS_W = 3;
  localparam int unsigned TKV_XL_INV_KIND_W = 2;
  localparam int unsigned TKV_XL_PORT_W = 3;
  localparam int unsigned TKV_XL_MSHR_W = TKV_XL_AXI_ID_W;
  localparam int unsigned TKV_XL_PAIR_W_MAX = TKV_XL_BLOCK_W_MAX - 1;
  localparam int unsigned TKV_XL_SET_W_MAX = 8;
  localparam int unsigned TKV_XL_CAPACITY_W_MAX = TKV_XL_BLOCK_W_MAX + 1;

  // Table bases are 64-byte aligned, and reads are of 8 bytes
  localparam int unsigned TKV_XL_BASE_ALIGN_W = 6;
  localparam int unsigned TKV_XL_PAIR_BYTES_W = 3;
  localparam int unsigned TKV_XL_BASE_W_MAX = TKV_XL_ADDR_W_MAX - TKV_XL_BASE_ALIGN_W;

  // AXI read attributes
  localparam logic [TKV_XL_AXI_LEN_W-1:0] TKV_XL_AXI_LEN_ONE = 8'd0;
  localparam logic [TKV_XL_AXI_SIZE_W-1:0] TKV_XL_AXI_SIZE_8B = 3'd3;
  localparam logic [TKV_XL_AXI_BURST_W-1:0] TKV_XL_AXI_BURST_INCR = 2'd1;
  localparam logic TKV_XL_AXI_LOCK_NORMAL = 1'b0;

  typedef enum logic [TKV_XL_AXI_RESP_W-1:0] {
    XL_RESP_OKAY   = 2'd0,
    XL_RESP_EXOKAY = 2'd1,
    XL_RESP_SLVERR = 2'd2,
    XL_RESP_DECERR = 2'd3
  } xl_axi_resp_e;

  // APB
  localparam int unsigned TKV_XL_APB_ADDR_W = 12;
  localparam int unsigned TKV_XL_APB_DATA_W = 32;
  localparam int unsigned TKV_XL_APB_STRB_W = TKV_XL_APB_DATA_W / 8;

  // Release in the ID register
  localparam int unsigned TKV_XL_VERSION_W = 8;
  localparam logic [15:0] TKV_XL_ID_BLOCK = 16'h5458;
  localparam logic [TKV_XL_VERSION_W-1:0] TKV_XL_VERSION_MAJOR = 8'd0;
  localparam logic [TKV_XL_VERSION_W-1:0] TKV_XL_VERSION_MINOR = 8'd1;

  // Fields sized for the largest build. Modules zero-extend their own widths
  // into them, and synthesis drops the bits that stay constant.
  typedef logic [TKV_XL_TAG_W_MAX-1:0] xl_tag_t;
  typedef logic [TKV_XL_SEQ_W_MAX-1:0] xl_seq_t;
  typedef logic [TKV_XL_BLOCK_W_MAX-1:0] xl_block_t;
  typedef logic [TKV_XL_PAIR_W_MAX-1:0] xl_pair_index_t;
  typedef logic [TKV_XL_GEN_W_MAX-1:0] xl_gen_t;
  typedef logic [TKV_XL_CAPACITY_W_MAX-1:0] xl_capacity_t;
  typedef logic [TKV_XL_BASE_W_MAX-1:0] xl_base_t;
  typedef logic [TKV_XL_SET_W_MAX-1:0] xl_set_t;
  typedef logic [TKV_XL_PAGE_W-1:0] xl_page_t;
  typedef logic [TKV_XL_MSHR_W-1:0] xl_mshr_t;
  typedef logic [TKV_XL_PORT_W-1:0] xl_port_t;

  // Pair address without its three zero bits
  typedef logic [TKV_XL_ADDR_W_MAX-TKV_XL_PAIR_BYTES_W-1:0] xl_pair_addr_t;

  // Lookup status codes
  typedef enum logic [TKV_XL_STATUS_W-1:0] {
    XL_ST_OK         = 3'd0,
    XL_ST_NOT_MAPPED = 3'd1,
    XL_ST_RANGE      = 3'd2,
    XL_ST_SEQ_OFF    = 3'd3,
    XL_ST_BUS_ERROR  = 3'd4
  } xl_status_e;

  // Invalidation kinds, on the channel and in CMD.KIND
  typedef enum logic [TKV_XL_INV_KIND_W-1:0] {
    XL_INV_PAIR = 2'd0,
    XL_INV_SEQ  = 2'd1,
    XL_INV_ALL  = 2'd2,
    XL_INV_RSVD = 2'd3
  } xl_inv_kind_e;

  // CMD.OP
  typedef enum logic [1:0] {
    XL_CMD_NONE       = 2'd0,
    XL_CMD_WRITE      = 2'd1,
    XL_CMD_READ       = 2'd2,
    XL_CMD_INVALIDATE = 2'd3
  } xl_cmd_op_e;

  // Error log kinds, in the order a beat is checked
  typedef enum logic [2:0] {
    XL_ERR_NONE    = 3'd0,
    XL_ERR_SLVERR  = 3'd1,
    XL_ERR_DECERR  = 3'd2,
    XL_ERR_BAD_ID  = 3'd3,
    XL_ERR_NO_LAST = 3'd4,
    XL_ERR_EXOKAY  = 3'd5
  } xl_err_kind_e;

  // Item in the pick register and down the pipeline
  typedef enum logic [2:0] {
    XL_ITEM_LOOKUP = 3'd0,
    XL_ITEM_PAIR   = 3'd1,
    XL_ITEM_SEQ    = 3'd2,
    XL_ITEM_ALL    = 3'd3,
    XL_ITEM_WRITE  = 3'd4,
    XL_ITEM_READ   = 3'd5
  } xl_item_e;

  // Response entry states
  typedef enum logic [2:0] {
    XL_RSP_FREE     = 3'd0,
    XL_RSP_PIPE     = 3'd1,
    XL_RSP_WAIT     = 3'd2,
    XL_RSP_UNISSUED = 3'd3,
    XL_RSP_DONE     = 3'd4
  } xl_rsp_state_e;

  // Block table entry in memory
  typedef struct packed {
    logic                     mapped;
    logic [10:0]              ignored;
    logic [TKV_XL_PAGE_W-1:0] page;
  } xl_entry_t;

  // One 8-byte read, little-endian, so the even entry is in the low word
  typedef struct packed {
    xl_entry_t odd;
    xl_entry_t even;
  } xl_pair_t;

  // Half of a TLB way
  typedef struct packed {
    logic     mapped;
    xl_page_t page;
  } xl_half_t;

  // Directory entry, one RAM word
  typedef struct packed {
    xl_base_t     base;
    xl_capacity_t capacity;
  } xl_dir_entry_t;

  // Lookup as it leaves the port FIFO
  typedef struct packed {
    xl_tag_t   tag;
    xl_seq_t   seq;
    xl_block_t block;
  } xl_lk_req_t;

  // Answer written into a response entry
  typedef struct packed {
    xl_tag_t    tag;
    xl_status_e status;
    xl_page_t   page;
  } xl_lk_rsp_t;

  // MSHR key, matched by every miss
  typedef struct packed {
    xl_seq_t        seq;
    xl_pair_index_t pair;
    xl_gen_t        gen;
  } xl_mshr_key_t;

  // Invalidation on its way to the pick
  typedef struct packed {
    xl_inv_kind_e kind;
    xl_seq_t      seq;
    xl_block_t    block;
  } xl_inv_t;

  // Error log record
  typedef struct packed {
    xl_err_kind_e kind;
    xl_mshr_t     id;
    xl_seq_t      seq;
    xl_block_t    block;
  } xl_err_rec_t;

  // Indices inside the unit
  localparam int unsigned TKV_XL_RSP_IDX_W = $clog2(TKV_XL_RSP_DEPTH_MAX);
  localparam int unsigned TKV_XL_SLOT_W = $clog2(TKV_XL_NUM_PORTS_MAX * TKV_XL_RSP_DEPTH_MAX);
  localparam int unsigned TKV_XL_WAY_W = $clog2(TKV_XL_TLB_WAYS_MAX);

  typedef logic [TKV_XL_RSP_IDX_W-1:0] xl_rsp_idx_t;
  typedef logic [TKV_XL_SLOT_W-1:0] xl_slot_t;
  typedef logic [TKV_XL_WAY_W-1:0] xl_way_t;

  // Invalidation or command held for the pick, valid in the cycle before the
  // pick edge and only then
  typedef struct packed {
    logic      valid;
    xl_item_e  item;
    xl_seq_t   seq;
    xl_block_t block;
  } xl_inv_item_t;

  // Directory word and enable of a WRITE, held until the WRITE is done
  typedef struct packed {
    xl_dir_entry_t entry;
    logic          enable;
  } xl_dir_write_t;

  // Lookup leaving its FIFO at the pick edge, to its response entry
  typedef struct packed {
    logic        valid;
    xl_port_t    port;
    xl_rsp_idx_t entry;
    xl_tag_t     tag;
    logic        half;
    logic        epoch;
  } xl_take_t;

  // Pick register, the read stage's item
  typedef struct packed {
    logic        valid;
    xl_item_e    item;
    xl_port_t    port;
    xl_rsp_idx_t entry;
    xl_seq_t     seq;
    xl_block_t   block;
    xl_set_t     set;
  } xl_pick_t;

  // Directory read of the compare stage
  typedef struct packed {
    xl_dir_entry_t entry;
    logic          enable;
    xl_gen_t       gen;
  } xl_dir_read_t;

  // What resolve does with a lookup
  typedef enum logic [1:0] {
    XL_RES_DONE     = 2'd0,
    XL_RES_WAIT     = 2'd1,
    XL_RES_UNISSUED = 2'd2
  } xl_res_e;

  // A lookup leaving resolve at this edge
  typedef struct packed {
    logic          valid;
    xl_port_t      port;
    xl_rsp_idx_t   entry;
    xl_res_e       kind;
    xl_status_e    status;
    xl_page_t      page;
    xl_mshr_t      mshr;
    logic          alloc;
    xl_mshr_key_t  key;
    xl_pair_addr_t addr;
    logic          hint_valid;
    xl_way_t       hint;
  } xl_resolve_t;

  // Unissued miss that takes a free MSHR in this cycle
  typedef struct packed {
    logic         valid;
    xl_mshr_key_t key;
    xl_mshr_t     mshr;
  } xl_taker_t;

  // R beat decoded in this cycle that ends an outstanding read
  typedef struct packed {
    logic     valid;
    xl_mshr_t mshr;
    logic     error;
    xl_pair_t data;
  } xl_bcast_t;

  // Pair written into the TLB at the end of this cycle
  typedef struct packed {
    logic         valid;
    xl_mshr_key_t key;
    logic         hint_valid;
    xl_way_t      hint;
    xl_pair_t     data;
  } xl_fill_t;

  // Counter events of one cycle
  typedef struct packed {
    logic                     lookup;
    logic                     hit;
    logic                     miss;
    logic                     merge;
    logic [TKV_XL_SLOT_W:0]   take_merges;
    logic                     bus_error;
  } xl_events_t;

  // Set index of a pair. The sequence is bit-reversed and folded into
  // set_w bits before the XOR, so that few sequences still spread over every
  // set. Both widths must be constants at the call.
  function automatic xl_set_t xl_set_index(input xl_seq_t seq, input xl_pair_index_t pair,
                                           input int unsigned seq_w, input int unsigned set_w);
    xl_set_t index;
    index = '0;
    for (int j = 0; j < TKV_XL_SET_W_MAX; j++) begin
      if (j < set_w) begin
        index[j] = pair[j];
      end
    end
    for (int k = 0; k < TKV_XL_SEQ_W_MAX; k++) begin
      if (k < seq_w) begin
        index[set_w-1-(k%set_w)] ^= seq[k];
      end
    end
    return index;
  endfunction

  // Register offsets
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ID = 12'h000;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_PARAMS = 12'h004;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_TLB_PARAMS = 12'h008;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CTRL = 12'h00C;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_STATUS = 12'h010;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_IRQ_STATUS = 12'h014;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_IRQ_ENABLE = 12'h018;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_INDEX = 12'h020;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_BASE_LO = 12'h024;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_BASE_HI = 12'h028;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_CAPACITY = 12'h02C;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_CTRL = 12'h030;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_DIR_GEN = 12'h034;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_INV_BLOCK = 12'h038;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CMD = 12'h03C;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CNT_LOOKUP = 12'h040;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CNT_HIT = 12'h044;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CNT_MISS = 12'h048;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CNT_MERGE = 12'h04C;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_CNT_BUS_ERROR = 12'h050;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ERR_LEVEL = 12'h060;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ERR_DROPPED = 12'h064;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ERR_INFO = 12'h068;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ERR_BLOCK = 12'h06C;
  localparam logic [TKV_XL_APB_ADDR_W-1:0] TKV_XL_REG_ERR_POP = 12'h070;

  // Register sizes
  localparam int unsigned TKV_XL_COUNTER_W = 32;
  localparam int unsigned TKV_XL_ERR_LOG_DEPTH = 8;
  localparam int unsigned TKV_XL_ERR_DROPPED_W = 8;
  localparam int unsigned TKV_XL_OUTSTANDING_W = 5;

  // PARAMS and TLB_PARAMS
  typedef struct packed {
    logic [1:0] zero_31;
    logic [5:0] addr_w;
    logic [2:0] zero_23;
    logic [4:0] block_w;
    logic [3:0] zero_15;
    logic [3:0] seq_w;
    logic [3:0] tag_w_m1;
    logic [3:0] ports_m1;
  } xl_params_reg_t;

  typedef struct packed {
    logic [11:0] zero_31;
    logic [3:0]  gen_w;
    logic [3:0]  rsp_depth_m1;
    logic [3:0]  mshr_m1;
    logic [3:0]  ways;
    logic [3:0]  sets_log2;
  } xl_tlb_params_reg_t;

  // CTRL
  typedef struct packed {
    logic [20:0]                   zero_31;
    logic [TKV_XL_AXI_PROT_W-1:0]  arprot;
    logic [TKV_XL_AXI_CACHE_W-1:0] arcache;
    logic [2:0]                    zero_3;
    logic                          enable;
  } xl_ctrl_reg_t;

  localparam logic [TKV_XL_AXI_CACHE_W-1:0] TKV_XL_ARCACHE_RESET = 4'h3;
  localparam logic [TKV_XL_AXI_PROT_W-1:0] TKV_XL_ARPROT_RESET = 3'h0;
  localparam xl_ctrl_reg_t TKV_XL_CTRL_RESET = '{
      zero_31: '0,
      arprot: TKV_XL_ARPROT_RESET,
      arcache: TKV_XL_ARCACHE_RESET,
      zero_3: '0,
      enable: 1'b0
  };

  // STATUS
  typedef struct packed {
    logic [18:0]                     zero_31;
    logic [TKV_XL_OUTSTANDING_W-1:0] outstanding;
    logic [5:0]                      zero_7;
    logic                            busy;
    logic                            idle;
  } xl_status_reg_t;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned TKV_XL_IRQ_W = 4;
  localparam int unsigned TKV_XL_IRQ_BUS_ERROR = 0;
  localparam int unsigned TKV_XL_IRQ_PROTOCOL = 1;
  localparam int unsigned TKV_XL_IRQ_DROPPED = 2;
  localparam int unsigned TKV_XL_IRQ_CMD_DONE = 3;

  // CMD
  typedef struct packed {
    logic [25:0]  zero_31;
    xl_inv_kind_e kind;
    logic [1:0]   zero_3;
    xl_cmd_op_e   op;
  } xl_cmd_reg_t;

  // ERR_INFO
  typedef struct packed {
    logic [5:0]               zero_31;
    xl_seq_t                  seq;
    logic [7:0]               zero_15;
    logic [TKV_XL_MSHR_W-1:0] id;
    logic                     zero_3;
    xl_err_kind_e             kind;
  } xl_err_info_reg_t;

endpackage
