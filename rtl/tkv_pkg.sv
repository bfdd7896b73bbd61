// Shared types, codes and micro-op formats of the page allocator
package tkv_pkg;

  // Interface constants
  localparam int unsigned TKV_PAGE_W = 20;
  localparam int unsigned TKV_REQ_PAGE_W = 32;
  localparam int unsigned TKV_ORDER_W = 4;
  localparam int unsigned TKV_COUNT_W = 5;
  localparam int unsigned TKV_BATCH_MAX = 16;
  localparam int unsigned TKV_TAG_W_MAX = 16;
  localparam int unsigned TKV_STREAM_W = 3;
  localparam int unsigned TKV_STREAMS_MAX = 8;
  localparam int unsigned TKV_SLOT_W = 3;
  localparam int unsigned TKV_ORDERS_MAX = 10;
  localparam int unsigned TKV_NUM_RSV_MAX = 8;

  // Storage constants
  localparam int unsigned TKV_WORD_W = 64;
  localparam int unsigned TKV_WORD_BITS_W = 6;
  localparam int unsigned TKV_QUEUE_DEPTH = 16;
  localparam int unsigned TKV_QCOUNT_W = 5;

  // Exact free count of one order, up to 2^20 blocks
  localparam int unsigned TKV_FREE_W = TKV_PAGE_W + 1;

  // Parts of one source block used by a batch, up to 2^(MAX_ORDER-1)
  localparam int unsigned TKV_PARTS_W = TKV_ORDERS_MAX;

  // APB
  localparam int unsigned TKV_APB_ADDR_W = 12;
  localparam int unsigned TKV_APB_DATA_W = 32;

  // Release in the ID register
  localparam int unsigned TKV_VERSION_W = 8;
  localparam logic [TKV_VERSION_W-1:0] TKV_VERSION_MAJOR = 8'd0;
  localparam logic [TKV_VERSION_W-1:0] TKV_VERSION_MINOR = 8'd9;

  typedef logic [TKV_PAGE_W-1:0] page_t;
  typedef logic [TKV_PAGE_W-1:0] block_t;
  typedef logic [TKV_REQ_PAGE_W-1:0] req_page_t;
  typedef logic [TKV_ORDER_W-1:0] order_t;
  typedef logic [TKV_COUNT_W-1:0] count_t;
  typedef logic [TKV_TAG_W_MAX-1:0] tag_t;
  typedef logic [TKV_STREAM_W-1:0] stream_t;
  typedef logic [TKV_SLOT_W-1:0] slot_t;
  typedef logic [TKV_FREE_W-1:0] free_count_t;
  typedef logic [TKV_QCOUNT_W-1:0] qcount_t;
  typedef logic signed [TKV_COUNT_W+1:0] count_delta_t;
  typedef logic [TKV_PARTS_W-1:0] parts_t;
  typedef logic [TKV_WORD_W-1:0] word_t;

  // Request operation codes
  typedef enum logic [1:0] {
    OP_ALLOC = 2'd0,
    OP_FREE  = 2'd1,
    OP_BATCH = 2'd2,
    OP_RSVD  = 2'd3
  } op_e;

  // Response status codes
  typedef enum logic [2:0] {
    ST_OK            = 3'd0,
    ST_NO_SPACE      = 3'd1,
    ST_BAD_REQUEST   = 3'd2,
    ST_BAD_RANGE     = 3'd3,
    ST_MISALIGNED    = 3'd4,
    ST_NOT_ALLOCATED = 3'd5,
    ST_WRONG_ORDER   = 3'd6,
    ST_RSVD          = 3'd7
  } status_e;

  // Accepted request on its way from the front end to the issue unit
  typedef struct packed {
    op_e     op;
    order_t  order;
    count_t  count;
    page_t   page;
    tag_t    tag;
    stream_t stream;
    slot_t   slot;
  } op_t;

  // Allocation plan, built at issue from the exact counts
  typedef struct packed {
    logic                                       fits;
    order_t                                     order;
    count_t                                     count;
    logic [TKV_ORDERS_MAX-1:0][TKV_COUNT_W-1:0] take;
    order_t                                     src_order;
    parts_t                                     src_used;
    order_t                                     read_top;
  } plan_t;

  // Free map micro-ops of the update stage
  typedef enum logic {
    UPD_INSERT = 1'b0,
    UPD_REMOVE = 1'b1
  } upd_e;

  typedef struct packed {
    logic   valid;
    upd_e   kind;
    block_t block;
  } map_upd_t;

  // Order table marks of one allocation, all at one order
  typedef struct packed {
    logic                                     valid;
    order_t                                   order;
    logic [TKV_BATCH_MAX-1:0]                 mask;
    logic [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] block;
  } mark_t;

  // Order table check of one free
  typedef struct packed {
    logic   valid;
    order_t order;
    page_t  page;
  } check_t;

  // Early read of the free that fires in the next cycle
  typedef struct packed {
    logic   valid;
    order_t order;
    page_t  page;
  } ahead_t;

  // Count change of one coalesced free, applied in its update stage. The
  // masks repeat the orders and depth decoded, one bit per order.
  typedef struct packed {
    logic                      valid;
    order_t                    order;
    order_t                    depth;
    logic [TKV_ORDERS_MAX-1:0] removed;
    logic [TKV_ORDERS_MAX-1:0] inserted;
  } merge_t;

  // Response written into a stream's slot
  typedef struct packed {
    logic                                     valid;
    stream_t                                  stream;
    slot_t                                    slot;
    status_e                                  status;
    count_t                                   count;
    logic [TKV_BATCH_MAX-1:0][TKV_PAGE_W-1:0] page;
  } rsp_wr_t;

  // Rejected request, for the error log
  typedef struct packed {
    logic    valid;
    status_e status;
    stream_t stream;
    tag_t    tag;
    order_t  order;
    req_page_t page;
  } err_rec_t;

  // Initializer block emission
  typedef struct packed {
    logic   valid;
    order_t order;
    block_t block;
  } init_blk_t;

endpackage
