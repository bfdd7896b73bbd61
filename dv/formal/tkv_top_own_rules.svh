// Ownership rules of one tracked page, shared by the top-level ownership harnesses

  // Tracked page, any page of the pool, fixed for the whole trace
  pool_page_t tracked;

  always_ff @(posedge i_clk) begin
    tracked <= tracked;
  end

  // Micro-ops at the map and table ports, and the places a queue holds
  map_upd_t [MAX_ORDER-1:0]                      map_upd;
  count_t   [MAX_ORDER-1:0]                      pop_n;
  block_t   [MAX_ORDER-1:0][TKV_QUEUE_DEPTH-1:0] queue_block;
  qcount_t  [MAX_ORDER-1:0]                      queue_count;
  logic     [MAX_ORDER-1:0]                      tail_valid;
  block_t   [MAX_ORDER-1:0]                      tail_block;
  mark_t                                         mark;
  check_t                                        check;
  status_e                                       check_status;
  logic                                          init_clear;
  logic                                          init_done;
  logic     [MAX_ORDER-1:0]                      staged;
  logic     [MAX_ORDER-1:0]                      refilled;

  assign map_upd      = u_top.map_upd;
  assign pop_n        = u_top.pop_n;
  assign queue_block  = u_top.queue_block;
  assign queue_count  = u_top.queue_count;
  assign tail_valid   = u_top.tail_valid;
  assign tail_block   = u_top.tail_block;
  assign mark         = u_top.mark;
  assign check        = u_top.check;
  assign check_status = u_top.check_status;
  assign init_clear   = u_top.init_clear;
  assign init_done    = u_top.init_done;

  // A map drops the block bits above its own width at the port, so blocks
  // are compared as the pages they name inside the pool.
  function automatic logic covers(block_t block, int m);
    return pool_page_t'(32'(block) << m) == (tracked & ~pool_page_t'((32'd1 << m) - 1));
  endfunction

  for (genvar m = 0; m < MAX_ORDER; m++) begin : g_stage
    logic   [TKV_WORD_BITS_W-1:0] position;
    block_t                       stage_block;
    logic                         stage_match;

    assign position = TKV_WORD_BITS_W'(tracked >> m);
    assign stage_block = (block_t'(u_top.g_map[m].u_map.stage_word_r) << TKV_WORD_BITS_W)
        | block_t'(position);
    assign stage_match = covers(stage_block, m);
    assign staged[m] = stage_match && (u_top.g_map[m].u_map.stage_r != 0)
        && u_top.g_map[m].u_map.stage_bits_r[position];

    // Block on its way from staging to the queue
    block_t refill_block;
    logic   refill_match;

    assign refill_block = block_t'(u_top.g_map[m].u_map.refill_block_r);
    assign refill_match = covers(refill_block, m);
    assign refilled[m] = refill_match && u_top.g_map[m].u_map.refill_valid_r;
  end

  // Tracked page in this cycle's micro-ops and in the queues
  logic   [MAX_ORDER-1:0] taken;
  logic   [MAX_ORDER-1:0] inserted;
  logic   [MAX_ORDER-1:0] held;
  logic   [MAX_ORDER-1:0] held_twice;
  logic                   marked;
  logic                   marked_twice;
  logic                   released;
  order_t                 insert_order;
  check_t                 check_r;

  always_comb begin
    taken = '0;
    inserted = '0;
    held = '0;
    held_twice = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (map_upd[m].valid && (map_upd[m].kind == UPD_REMOVE) && covers(map_upd[m].block, m)) begin
        taken[m] = 1'b1;
      end
      if (map_upd[m].valid && (map_upd[m].kind == UPD_INSERT) && covers(map_upd[m].block, m)) begin
        inserted[m] = 1'b1;
      end
      if (tail_valid[m] && covers(tail_block[m], m)) inserted[m] = 1'b1;
      for (int i = 0; i < TKV_QUEUE_DEPTH; i++) begin
        if ((count_t'(i) < pop_n[m]) && covers(queue_block[m][i], m)) taken[m] = 1'b1;
        if ((qcount_t'(i) < queue_count[m]) && covers(queue_block[m][i], m)) begin
          held_twice[m] = held_twice[m] || held[m];
          held[m] = 1'b1;
        end
      end
      held_twice[m] = held_twice[m] || (held[m] && staged[m]);
      held[m] = held[m] || staged[m];
      held_twice[m] = held_twice[m] || (held[m] && refilled[m]);
      held[m] = held[m] || refilled[m];
    end

    insert_order = '0;
    for (int m = 0; m < MAX_ORDER; m++) begin
      if (inserted[m]) insert_order = order_t'(m);
    end

    marked = 1'b0;
    marked_twice = 1'b0;
    for (int i = 0; i < TKV_BATCH_MAX; i++) begin
      if (mark.valid && mark.mask[i] && covers(mark.block[i], int'(mark.order))) begin
        marked_twice = marked_twice || marked;
        marked = 1'b1;
      end
    end

    released = check_r.valid && (check_status == ST_OK) &&
        covers(block_t'(check_r.page >> check_r.order), int'(check_r.order));
  end

  // Initial pool at the tracked page, from the reserved ranges
  // The initial block of a page is the largest aligned block around it that
  // holds no reserved page, up to order MAX_ORDER-1.
  function automatic logic range_hit(int unsigned first, int unsigned size);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < NUM_RSV; i++) begin
      if ((RSV_COUNT[i] != '0) && (64'(RSV_BASE[i]) < 64'(first) + 64'(size))
          && (64'(first) < 64'(RSV_BASE[i]) + 64'(RSV_COUNT[i]))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  logic   reserved;
  order_t initial_order;

  always_comb begin
    reserved = range_hit(32'(tracked), 1);
    initial_order = '0;
    for (int m = 1; m < MAX_ORDER; m++) begin
      if (!range_hit(32'(tracked) & ~((32'd1 << m) - 1), 32'd1 << m)) initial_order = order_t'(m);
    end
  end
