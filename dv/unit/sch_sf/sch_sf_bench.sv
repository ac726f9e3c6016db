// Snoop filter bench for one SF_SETS: drives sch_sf as the pipe does and checks it against a model.
// The model keeps every set's 16 entries, their pending ECC errors and the pseudo-LRU bits, and
// predicts the posted buffers so that the S1 stall can be checked cycle by cycle.

module sch_sf_bench #(
    parameter int SF_SETS = 16
) ();
  `include "sch_params.vh"
  `include "sch_dir.vh"
  `include "sch_regs.vh"

  function automatic int hamming_bits(int width);
    int bits = 1;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits;
  endfunction

  localparam int SET_W = $clog2(SF_SETS);
  localparam int TAG_W = LINE_ADDR_W - SET_W;
  localparam int ENTRY_W = SF_TAG_LSB + TAG_W;
  localparam int CODE_W = ENTRY_W + hamming_bits(ENTRY_W) + 1;
  localparam int ALL_WAYS = (1 << SF_WAYS) - 1;
  localparam int TAG_POOL = 24;

  // Errors the model tracks per way
  localparam int ERR_NONE = 0;
  localparam int ERR_SINGLE = 1;
  localparam int ERR_DOUBLE = 2;

  // Pipe actions for a header in S4
  localparam int ACT_AUTO = 0;
  localparam int ACT_ALLOC_EXCL = 1;
  localparam int ACT_ALLOC_SHARED = 2;
  localparam int ACT_SCRUB = 3;
  localparam int ACT_NONE = 4;

  // Pin choices
  localparam int PIN_NONE = 0;
  localparam int PIN_SPARSE = 1;
  localparam int PIN_HEAVY = 2;
  localparam int PIN_ALL_BUT_BROKEN = 3;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SF_WAYS-1:0] ways_t;

  typedef struct {
    bit   hit;
    int   hit_way;
    bit   victim_ok;
    int   victim_way;
    bit   tainted;
    bit   ecc;
    bit   event_valid;
    bit   event_double;
    bit   event_several;
    int   event_way;
    tag_t event_tag;
    bit   event_tag_known;
  } result_t;

  typedef struct {
    bit valid;
    int set;
    tag_t tag;
    int pin_mode;
    ways_t pin;
    int action;
    bit inject;
    bit inject_double;
    int inject_a;
    int inject_b;
    result_t res;
    bit write;
    bit scrub;
    bit touch;
    int way;
    entry_t entry;
  } header_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sf_init_done;
  logic lookup_s1 = 1'b0;
  logic [SET_W-1:0] set_s1 = '0;
  tag_t tag_s1 = '0;
  logic stall_s1;
  logic hold_s2 = 1'b0;
  ways_t pin_s3 = '0;
  logic hit_s3;
  logic [WAY_W-1:0] hit_way_s3;
  entry_t hit_entry_s3;
  logic victim_ok_s3;
  logic [WAY_W-1:0] victim_way_s3;
  entry_t victim_entry_s3;
  logic tainted_s3;
  logic ecc_s3;
  logic write_s4 = 1'b0;
  logic scrub_s4 = 1'b0;
  logic [WAY_W-1:0] way_s4 = '0;
  entry_t entry_s4 = '0;
  logic touch_s4 = 1'b0;
  logic inject_arm = 1'b0;
  logic inject_double = 1'b0;
  logic [ECC_BIT_INDEX_W-1:0] inject_bit_a = '0;
  logic [ECC_BIT_INDEX_W-1:0] inject_bit_b = '0;
  logic inject_done;
  logic err_valid;
  logic [ERR_EVENT_W-1:0] err_event;

  sch_sf #(
      .SF_SETS(SF_SETS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sf_init_done(sf_init_done),
      .pipe_sf_lookup_s1(lookup_s1),
      .pipe_sf_set_s1(set_s1),
      .pipe_sf_tag_s1(tag_s1),
      .sf_pipe_stall_s1(stall_s1),
      .pipe_sf_hold_s2(hold_s2),
      .pipe_sf_pin_s3(pin_s3),
      .pipe_sf_recall_s3(1'b0),
      .sf_pipe_occupied_s3(),
      .sf_pipe_hit_s3(hit_s3),
      .sf_pipe_hit_way_s3(hit_way_s3),
      .sf_pipe_hit_entry_s3(hit_entry_s3),
      .sf_pipe_victim_ok_s3(victim_ok_s3),
      .sf_pipe_victim_way_s3(victim_way_s3),
      .sf_pipe_victim_entry_s3(victim_entry_s3),
      .sf_pipe_tainted_s3(tainted_s3),
      .sf_pipe_ecc_s3(ecc_s3),
      .pipe_sf_write_s4(write_s4),
      .pipe_sf_scrub_s4(scrub_s4),
      .pipe_sf_way_s4(way_s4),
      .pipe_sf_entry_s4(entry_s4),
      .pipe_sf_touch_s4(touch_s4),
      .ras_sf_inject_arm(inject_arm),
      .ras_sf_inject_double(inject_double),
      .ras_sf_inject_bit_a(inject_bit_a),
      .ras_sf_inject_bit_b(inject_bit_b),
      .sf_ras_inject_done(inject_done),
      .sf_ras_err_valid(err_valid),
      .sf_ras_err_event(err_event)
  );

  // Random numbers, the same in every simulator
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % limit);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Model
  entry_t model_entry[SF_SETS][SF_WAYS];
  int model_error[SF_SETS][SF_WAYS];
  logic [PLRU_W-1:0] model_plru[SF_SETS];
  bit model_posted[SF_BANKS];
  int model_posted_set[SF_BANKS];
  tag_t tag_pool[TAG_POOL];

  function automatic logic [SF_STATE_W-1:0] state_of(entry_t entry);
    return entry[SF_STATE_LSB+:SF_STATE_W];
  endfunction

  function automatic tag_t tag_of(entry_t entry);
    return entry[SF_TAG_LSB+:TAG_W];
  endfunction

  function automatic logic [SF_CLASS_W-1:0] class_of(logic [AGENTS-1:0] sharers);
    int holders = $countones(sharers);
    if (holders >= 3) return SF_CLASS_MANY;
    if (holders == 2) return SF_CLASS_TWO;
    return SF_CLASS_ONE;
  endfunction

  function automatic entry_t make_entry(tag_t tag, logic [SF_STATE_W-1:0] state,
                                        logic [SF_CLASS_W-1:0] sharer_class,
                                        logic [AGENTS-1:0] sharers);
    entry_t entry = '0;
    entry[SF_TAG_LSB+:TAG_W] = tag;
    entry[SF_STATE_LSB+:SF_STATE_W] = state;
    entry[SF_CLASS_LSB+:SF_CLASS_W] = sharer_class;
    entry[SF_SHARERS_LSB+:AGENTS] = sharers;
    return entry;
  endfunction

  function automatic bit way_broken(int set, int way);
    return model_error[set][way] == ERR_DOUBLE || state_of(model_entry[set][way]) == SF_BROKEN;
  endfunction

  function automatic ways_t broken_ways(int set);
    ways_t ways = '0;
    for (int way = 0; way < SF_WAYS; way++) ways[way] = way_broken(set, way);
    return ways;
  endfunction

  // The walk leaves every entry zero (INVALID) and the pseudo-LRU bits zero
  task automatic model_clear();
    for (int set = 0; set < SF_SETS; set++) begin
      model_plru[set] = '0;
      for (int way = 0; way < SF_WAYS; way++) begin
        model_entry[set][way] = '0;
        model_error[set][way] = ERR_NONE;
      end
    end
    for (int bank = 0; bank < SF_BANKS; bank++) model_posted[bank] = 1'b0;
  endtask

  function automatic bit pool_has(int pool, int first, int span);
    return ((pool >> first) & ((1 << span) - 1)) != 0;
  endfunction

  function automatic result_t model_lookup(int set, tag_t tag, ways_t pin);
    result_t res;
    int candidate = 0;
    int empty = 0;
    int class_one = 0;
    int class_two = 0;
    int pool;
    int node = 0;
    int leaf = 0;
    int errors = 0;
    int hits = 0;
    res = '{default: 0};
    for (int way = 0; way < SF_WAYS; way++) begin
      logic [SF_STATE_W-1:0] state = state_of(model_entry[set][way]);
      bit double_error = model_error[set][way] == ERR_DOUBLE;
      bit live = !double_error && (state == SF_SHARED || state == SF_EXCL);
      if (live && tag_of(model_entry[set][way]) == tag) begin
        res.hit = 1'b1;
        res.hit_way = way;
        hits++;
      end
      if (way_broken(set, way)) res.tainted = 1'b1;
      if (model_error[set][way] != ERR_NONE) begin
        res.ecc = 1'b1;
        errors++;
      end
      if (!pin[way] && !way_broken(set, way)) candidate |= 1 << way;
      if (!double_error && state == SF_INVALID) empty |= 1 << way;
      if (model_entry[set][way][SF_CLASS_LSB+:SF_CLASS_W] == SF_CLASS_ONE) class_one |= 1 << way;
      if (model_entry[set][way][SF_CLASS_LSB+:SF_CLASS_W] == SF_CLASS_TWO) class_two |= 1 << way;
    end
    if (hits > 1) fail($sformatf("model holds tag %0h twice in set %0d", tag, set));

    // Invalid, then lowest class, then the pseudo-LRU walk
    if ((candidate & empty) != 0) pool = candidate & empty;
    else if ((candidate & ~empty & class_one) != 0) pool = candidate & ~empty & class_one;
    else if ((candidate & ~empty & class_two) != 0) pool = candidate & ~empty & class_two;
    else pool = candidate;
    res.victim_ok = candidate != 0;
    for (int level = 0; level < WAY_W; level++) begin
      int span = SF_WAYS >> (level + 1);
      bit left = pool_has(pool, 2 * leaf * span, span);
      bit right = pool_has(pool, (2 * leaf + 1) * span, span);
      bit go_right = (left && right) ? model_plru[set][node] : !left;
      leaf = 2 * leaf + int'(go_right);
      node = 2 * node + 1 + int'(go_right);
    end
    res.victim_way = leaf;

    // Error event: lowest uncorrectable way, else lowest corrected way
    res.event_valid = errors != 0;
    res.event_several = errors > 1;
    res.event_way = -1;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (model_error[set][way] == ERR_DOUBLE && !res.event_double) begin
        res.event_double = 1'b1;
        res.event_way = way;
      end
    end
    if (!res.event_double) begin
      for (int way = SF_WAYS - 1; way >= 0; way--) begin
        if (model_error[set][way] == ERR_SINGLE) res.event_way = way;
      end
    end
    // A BROKEN way holds whatever its uncorrectable read returned, so its tag is unknown
    if (res.event_way >= 0) begin
      res.event_tag = tag_of(model_entry[set][res.event_way]);
      res.event_tag_known = !res.event_double && !way_broken(set, res.event_way);
    end
    return res;
  endfunction

  task automatic model_write(header_t h, bit inject, bit inject_two, int bit_a, int bit_b);
    for (int way = 0; way < SF_WAYS; way++) begin
      bit broken = way_broken(h.set, way);
      if (!h.scrub && way == h.way) begin
        model_entry[h.set][way] = h.entry;
        model_entry[h.set][way][SF_CLASS_LSB+:SF_CLASS_W] =
            class_of(h.entry[SF_SHARERS_LSB+:AGENTS]);
      end
      if (broken) model_entry[h.set][way][SF_STATE_LSB+:SF_STATE_W] = SF_BROKEN;
      model_error[h.set][way] = ERR_NONE;
    end
    if (h.touch) begin
      for (int level = 0; level < WAY_W; level++) begin
        int node = (1 << level) - 1 + (h.way >> (WAY_W - level));
        model_plru[h.set][node] = !h.way[WAY_W-1-level];
      end
    end
    if (inject) begin
      bit a_in = bit_a < CODE_W;
      bit b_in = inject_two && bit_b < CODE_W;
      if (a_in ^ b_in) model_error[h.set][h.way] = ERR_SINGLE;
      else if (a_in && b_in && bit_a != bit_b) model_error[h.set][h.way] = ERR_DOUBLE;
    end
  endtask

  // Test state
  string test_name;
  string report_name;
  bit active;
  bit failed;
  int cycle_count;
  int watchdog_limit;

  int cfg_headers;
  int cfg_lookup_pct;
  int cfg_hold_pct;
  int cfg_pin_mode;
  int cfg_inject_pct;
  int cfg_double_pct;
  int cfg_wide_bits;
  int set_pool[$];
  header_t script[$];

  header_t pending;
  bit pending_valid;
  header_t h2;
  header_t h3;
  header_t h4;
  header_t h5;
  int issued;
  bit generate_more;

  // Injection register of the error unit
  bit arm;
  bit arm_double;
  int arm_a;
  int arm_b;

  // Coverage of the hazards the bench must reach
  int seen_stall;
  int seen_replace;
  int seen_posted_hit;
  int seen_s4_to_s1;
  int seen_bypass_s2;
  int seen_held_forward;
  int seen_hit;
  int seen_alloc;
  int seen_no_victim;
  int seen_one_free;
  int seen_corrected;
  int seen_uncorrectable;
  int seen_broken_tag;
  int seen_tainted;
  int seen_inject;
  int seen_several;

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED %s: %s (cycle %0d, SF_SETS %0d)", report_name, reason, cycle_count,
               SF_SETS);
      $error("sch_sf bench failure");
      $finish;
    end
  endfunction

  function automatic header_t empty_header();
    header_t h;
    h = '{default: 0};
    h.res = '{default: 0};
    return h;
  endfunction

  function automatic int random_set();
    if (set_pool.size() != 0) return set_pool[below(set_pool.size())];
    return below(SF_SETS);
  endfunction

  function automatic logic [AGENTS-1:0] random_sharers();
    logic [AGENTS-1:0] sharers = '0;
    int count = 1 + below(chance(20) ? 32 : 3);
    for (int i = 0; i < count; i++) sharers[below(AGENTS)] = 1'b1;
    return sharers;
  endfunction

  function automatic header_t random_header();
    header_t h = empty_header();
    h.valid = chance(cfg_lookup_pct);
    h.set = random_set();
    h.tag = tag_pool[below(TAG_POOL)];
    h.pin_mode = cfg_pin_mode;
    h.action = ACT_AUTO;
    return h;
  endfunction

  function automatic header_t script_header(int set, tag_t tag, int action);
    header_t h = empty_header();
    h.valid = 1'b1;
    h.set = set;
    h.tag = tag;
    h.pin_mode = PIN_NONE;
    h.action = action;
    return h;
  endfunction

  function automatic ways_t choose_pins(int mode, int set);
    ways_t pin = '0;
    case (mode)
      PIN_SPARSE: begin
        if (chance(3)) pin = ALL_WAYS;
        else for (int way = 0; way < SF_WAYS; way++) pin[way] = chance(10);
      end
      PIN_HEAVY: begin
        if (chance(25)) pin = ALL_WAYS;
        else if (chance(25)) pin = ways_t'(ALL_WAYS) & ~(ways_t'(1) << below(SF_WAYS));
        else for (int way = 0; way < SF_WAYS; way++) pin[way] = chance(50);
      end
      PIN_ALL_BUT_BROKEN: pin = ~broken_ways(set);
      default: pin = '0;
    endcase
    return pin;
  endfunction

  // What the pipe does in S4 with the S3 result of a header
  task automatic decide(ref header_t h);
    result_t res = h.res;
    entry_t  old;
    h.write = 1'b0;
    h.scrub = 1'b0;
    h.touch = 1'b0;
    h.way   = below(SF_WAYS);
    h.entry = {rnd(), rnd(), rnd()};
    case (h.action)
      ACT_AUTO: begin
        if (res.hit) begin
          int pick = below(100);
          old = model_entry[h.set][res.hit_way];
          if (pick < 40) begin
            h.write = 1'b1;
            h.way = res.hit_way;
            h.touch = 1'b1;
            h.entry = make_entry(
                h.tag,
                chance(
                    30
                ) ? SF_EXCL : SF_SHARED,
                SF_CLASS_W'(below(
                    4
                )),
                chance(
                    50) ? random_sharers() : old[SF_SHARERS_LSB+:AGENTS] | random_sharers()
            );
          end else if (pick < 55) begin
            h.write = 1'b1;
            h.way   = res.hit_way;
            h.touch = chance(50);
            h.entry = make_entry(h.tag, SF_INVALID, SF_CLASS_W'(below(4)), '0);
          end
        end else if (res.victim_ok && chance(70)) begin
          h.write = 1'b1;
          h.way = res.victim_way;
          h.touch = 1'b1;
          h.entry = make_entry(h.tag, chance(30) ? SF_EXCL : SF_SHARED, SF_CLASS_W'(below(4)),
                               random_sharers());
        end else if (chance(5)) begin
          h.write = 1'b1;
          h.scrub = 1'b1;
          h.touch = chance(50);
        end
      end
      ACT_ALLOC_EXCL, ACT_ALLOC_SHARED: begin
        if (!res.hit && res.victim_ok) begin
          h.write = 1'b1;
          h.way   = res.victim_way;
          h.touch = 1'b1;
          if (h.action == ACT_ALLOC_EXCL) begin
            h.entry = make_entry(h.tag, SF_EXCL, SF_CLASS_W'(below(4)), 32'h1 << below(AGENTS));
          end else begin
            h.entry = make_entry(h.tag, SF_SHARED, SF_CLASS_W'(below(4)), random_sharers());
          end
        end
      end
      ACT_SCRUB: begin
        h.write = 1'b1;
        h.scrub = 1'b1;
      end
      default: ;
    endcase

    // Every reported error is written back
    if (res.ecc && !h.write) begin
      h.write = 1'b1;
      h.touch = chance(50);
      if (res.hit && chance(50)) begin
        h.way   = res.hit_way;
        h.entry = model_entry[h.set][res.hit_way];
      end else begin
        h.scrub = 1'b1;
      end
    end
    if (h.write && !h.scrub) begin
      if (res.hit && h.way == res.hit_way) seen_hit++;
      else seen_alloc++;
    end
  endtask

  task automatic check_s3(ref header_t h);
    result_t res = model_lookup(h.set, h.tag, h.pin);
    h.res = res;
    if (hit_s3 !== res.hit)
      fail($sformatf("set %0d tag %0h: hit %b, model %b", h.set, h.tag, hit_s3, res.hit));
    if (res.hit) begin
      if (hit_way_s3 !== WAY_W'(res.hit_way))
        fail($sformatf("set %0d: hit way %0d, model %0d", h.set, hit_way_s3, res.hit_way));
      if (hit_entry_s3 !== model_entry[h.set][res.hit_way])
        fail($sformatf(
             "set %0d way %0d: hit entry %h, model %h",
             h.set,
             res.hit_way,
             hit_entry_s3,
             model_entry[h.set][res.hit_way]
             ));
    end
    if (victim_ok_s3 !== res.victim_ok)
      fail($sformatf(
           "set %0d pins %h: victim_ok %b, model %b", h.set, h.pin, victim_ok_s3, res.victim_ok));
    if (res.victim_ok) begin
      if (victim_way_s3 !== WAY_W'(res.victim_way))
        fail($sformatf(
             "set %0d pins %h: victim way %0d, model %0d",
             h.set,
             h.pin,
             victim_way_s3,
             res.victim_way
             ));
      if (victim_entry_s3 !== model_entry[h.set][res.victim_way])
        fail($sformatf(
             "set %0d way %0d: victim entry %h, model %h",
             h.set,
             res.victim_way,
             victim_entry_s3,
             model_entry[h.set][res.victim_way]
             ));
    end
    if (tainted_s3 !== res.tainted)
      fail($sformatf("set %0d: tainted %b, model %b", h.set, tainted_s3, res.tainted));
    if (ecc_s3 !== res.ecc) fail($sformatf("set %0d: ecc %b, model %b", h.set, ecc_s3, res.ecc));

    if (!res.victim_ok) seen_no_victim++;
    if ($countones(h.pin & ~broken_ways(h.set)) == SF_WAYS - 1) seen_one_free++;
    if (res.tainted) seen_tainted++;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (way_broken(h.set, way) && tag_of(model_entry[h.set][way]) == h.tag) seen_broken_tag++;
    end
  endtask

  task automatic check_event();
    logic [ERR_ID_W-1:0] id = err_event[0+:ERR_ID_W];
    logic [NODE_W-1:0] node = err_event[ERR_ID_W+:NODE_W];
    logic [ADDR_W-1:0] addr = err_event[ERR_ID_W+NODE_W+:ADDR_W];
    logic [ERR_CODE_W-1:0] code = err_event[ERR_ID_W+NODE_W+ADDR_W+:ERR_CODE_W];
    bit expected = h5.valid && h5.res.event_valid;
    logic [ERR_ID_W-1:0] expected_id;
    if (err_valid !== expected)
      fail($sformatf("error event valid %b, model %b", err_valid, expected));
    if (!expected) return;
    expected_id = ERR_ID_W'(h5.res.event_way) | (ERR_ID_W'(h5.res.event_several) << WAY_W);
    if (code !== (h5.res.event_double ? ERR_SF_UNCORRECTABLE : ERR_SF_CORRECTED))
      fail($sformatf("error code %0d for set %0d", code, h5.set));
    if (id !== expected_id) fail($sformatf("error id %h, model %h", id, expected_id));
    if (node !== '0) fail("error node field not zero");
    if (addr[LINE_OFS_W+:SET_W] !== SET_W'(h5.set) || addr[LINE_OFS_W-1:0] !== '0)
      fail($sformatf("error address %h does not name set %0d", addr, h5.set));
    if (h5.res.event_tag_known && addr[LINE_OFS_W+SET_W+:TAG_W] !== h5.res.event_tag)
      fail($sformatf("error address %h does not hold tag %h", addr, h5.res.event_tag));
    if (h5.res.event_several) seen_several++;
    if (h5.res.event_double) seen_uncorrectable++;
    else seen_corrected++;
  endtask

  // One clock: drive at the falling edge, check just after it, and update the model for the rising edge
  task automatic step();
    bit hold;
    bit lookup;
    bit post;
    bit posted_hit;
    bit taken;
    bit expected_stall;
    bit expected_done;
    int bank_s1;
    int bank_s4;

    @(negedge clk);
    cycle_count++;
    if (cycle_count > watchdog_limit) fail("cycle watchdog expired");

    if (!pending_valid && generate_more) begin
      if (script.size() != 0) pending = script.pop_front();
      else pending = random_header();
      pending_valid = 1'b1;
    end

    // S2 waits when its set is in S3, so that it never meets it again in S4
    hold = h2.valid && ((h3.valid && h3.set == h2.set) || chance(cfg_hold_pct));
    lookup = pending_valid && pending.valid && !hold;

    lookup_s1 = lookup;
    set_s1 = lookup ? SET_W'(pending.set) : SET_W'(below(SF_SETS));
    tag_s1 = lookup ? pending.tag : tag_pool[below(TAG_POOL)];
    hold_s2 = hold;
    pin_s3 = h3.valid ? h3.pin : ways_t'(rnd());
    post = h4.valid && h4.write;
    write_s4 = post;
    scrub_s4 = h4.scrub;
    way_s4 = WAY_W'(h4.way);
    entry_s4 = h4.entry;
    touch_s4 = h4.touch;
    inject_arm = arm;
    inject_double = arm_double;
    inject_bit_a = ECC_BIT_INDEX_W'(arm_a);
    inject_bit_b = ECC_BIT_INDEX_W'(arm_b);

    #1;
    bank_s1 = pending.set % SF_BANKS;
    bank_s4 = h4.set % SF_BANKS;
    posted_hit = model_posted[bank_s1] && model_posted_set[bank_s1] == pending.set;
    expected_stall = lookup && post && bank_s4 == bank_s1 && model_posted[bank_s4] &&
        model_posted_set[bank_s4] != h4.set && !posted_hit;
    if (stall_s1 !== expected_stall)
      fail($sformatf(
           "stall %b, model %b (S1 set %0d, S4 set %0d)",
           stall_s1,
           expected_stall,
           pending.set,
           h4.set
           ));
    taken = lookup && !expected_stall;

    expected_done = post && arm;
    if (inject_done !== expected_done)
      fail($sformatf("inject done %b, model %b", inject_done, expected_done));
    check_event();

    if (h3.valid) begin
      check_s3(h3);
      decide(h3);
    end else if (hit_s3 || victim_ok_s3 || tainted_s3 || ecc_s3) begin
      fail("S3 results asserted with no header in S3");
    end

    // Coverage
    if (expected_stall) seen_stall++;
    if (post && model_posted[bank_s4] && model_posted_set[bank_s4] != h4.set) seen_replace++;
    if (taken && post && h4.set == pending.set) seen_s4_to_s1++;
    else if (taken && posted_hit) seen_posted_hit++;
    if (h2.valid && post && h4.set == h2.set) begin
      if (hold) seen_held_forward++;
      else seen_bypass_s2++;
    end

    // The rising edge: S4 write, injection, posted buffers
    if (post) begin
      model_write(h4, arm, arm_double, arm_a, arm_b);
      if (arm) begin
        arm = 1'b0;
        seen_inject++;
      end
    end
    for (int bank = 0; bank < SF_BANKS; bank++) begin
      bit read = taken && bank == bank_s1 && !posted_hit;
      if (post && bank == bank_s4) begin
        model_posted[bank] = 1'b1;
        model_posted_set[bank] = h4.set;
      end else if (model_posted[bank] && !read) begin
        model_posted[bank] = 1'b0;
      end
    end
    if (h3.valid && !arm) begin
      if (h3.inject) begin
        arm = 1'b1;
        arm_double = h3.inject_double;
        arm_a = h3.inject_a;
        arm_b = h3.inject_b;
      end else if (chance(cfg_inject_pct)) begin
        arm = 1'b1;
        arm_double = chance(cfg_double_pct);
        arm_a = below(CODE_W + cfg_wide_bits);
        arm_b = below(CODE_W + cfg_wide_bits);
      end
    end

    // Advance the pipe
    h5 = h4;
    h4 = h3;
    if (h2.valid && !hold) begin
      h3 = h2;
      h3.pin = choose_pins(h3.pin_mode, h3.set);
    end else begin
      h3 = empty_header();
    end
    if (taken) begin
      h2 = pending;
      pending_valid = 1'b0;
      issued++;
    end else if (!hold) begin
      h2 = empty_header();
    end
    if (pending_valid && !pending.valid) pending_valid = 1'b0;
  endtask

  function automatic bit pipe_empty();
    return !pending_valid && !h2.valid && !h3.valid && !h4.valid && !h5.valid;
  endfunction

  // Run until a number of lookups were taken and the pipe is empty again
  task automatic run_headers(int count);
    int goal = issued + count;
    generate_more = 1'b1;
    while (issued < goal || script.size() != 0) step();
    generate_more = 1'b0;
    while (!pipe_empty()) step();
    step();
  endtask

  task automatic clear_pipe();
    pending = empty_header();
    pending_valid = 1'b0;
    h2 = empty_header();
    h3 = empty_header();
    h4 = empty_header();
    h5 = empty_header();
    arm = 1'b0;
    arm_double = 1'b0;
    arm_a = 0;
    arm_b = 0;
  endtask

  // Reset, then count the walk: sf_init_done must rise after exactly SF_SETS cycles
  task automatic reset_and_walk();
    int walk_cycles = 0;
    @(negedge clk);
    rst_n = 1'b0;
    lookup_s1 = 1'b0;
    hold_s2 = 1'b0;
    write_s4 = 1'b0;
    inject_arm = 1'b0;
    clear_pipe();
    model_clear();
    repeat (3) @(negedge clk);
    if (sf_init_done !== 1'b0) fail("sf_init_done set during reset");
    rst_n = 1'b1;
    while (sf_init_done !== 1'b1) begin
      @(negedge clk);
      walk_cycles++;
      cycle_count++;
      if (cycle_count > watchdog_limit) fail("cycle watchdog expired in the clear walk");
    end
    if (walk_cycles != SF_SETS)
      fail($sformatf("clear walk took %0d cycles, expected %0d", walk_cycles, SF_SETS));
  endtask

  // One lookup of every set, each expected empty
  task automatic scan_all_sets();
    for (int set = 0; set < SF_SETS; set++) begin
      script.push_back(script_header(set, tag_pool[below(TAG_POOL)], ACT_NONE));
    end
    run_headers(0);
  endtask

  task automatic require(int count, int least, string what);
    if (count < least) fail($sformatf("%s reached %0d times, needs %0d", what, count, least));
  endtask

  // Flip one stored bit in a bank, as a fault in the array would. Rows hold the 16 code words from
  // way 0 up, with the pseudo-LRU bits on top.
  task automatic flip_ram_bit(int set, int way, int position);
    int row = set / SF_BANKS;
    int index = way * CODE_W + position;
    case (set % SF_BANKS)
      0: u_dut.g_bank[0].u_ram.mem[row][index] = !u_dut.g_bank[0].u_ram.mem[row][index];
      1: u_dut.g_bank[1].u_ram.mem[row][index] = !u_dut.g_bank[1].u_ram.mem[row][index];
      2: u_dut.g_bank[2].u_ram.mem[row][index] = !u_dut.g_bank[2].u_ram.mem[row][index];
      3: u_dut.g_bank[3].u_ram.mem[row][index] = !u_dut.g_bank[3].u_ram.mem[row][index];
      4: u_dut.g_bank[4].u_ram.mem[row][index] = !u_dut.g_bank[4].u_ram.mem[row][index];
      5: u_dut.g_bank[5].u_ram.mem[row][index] = !u_dut.g_bank[5].u_ram.mem[row][index];
      6: u_dut.g_bank[6].u_ram.mem[row][index] = !u_dut.g_bank[6].u_ram.mem[row][index];
      default: u_dut.g_bank[7].u_ram.mem[row][index] = !u_dut.g_bank[7].u_ram.mem[row][index];
    endcase
  endtask

  function automatic bit pending_errors(int set);
    for (int way = 0; way < SF_WAYS; way++) if (model_error[set][way] != ERR_NONE) return 1'b1;
    return 1'b0;
  endfunction

  // Errors in several ways of one row at once, then a lookup of that row. With two_bits the first
  // way takes a double error.
  task automatic corrupt_rows(int count, bit two_bits);
    int inject_pct = cfg_inject_pct;
    cfg_inject_pct = 0;
    for (int i = 0; i < count; i++) begin
      int set = random_set();
      int first = below(SF_WAYS);
      int second = (first + 1 + below(SF_WAYS - 1)) % SF_WAYS;
      int bit_a = below(CODE_W);
      int bit_b = (bit_a + 1 + below(CODE_W - 1)) % CODE_W;
      for (int tries = 0; pending_errors(set); tries++) begin
        if (tries == 4) fail($sformatf("set %0d keeps an ECC error after lookups", set));
        script.push_back(script_header(set, tag_pool[below(TAG_POOL)], ACT_NONE));
        run_headers(0);
      end
      while (model_posted[set%SF_BANKS]) step();
      flip_ram_bit(set, first, bit_a);
      if (two_bits) flip_ram_bit(set, first, bit_b);
      flip_ram_bit(set, second, below(CODE_W));
      model_error[set][first]  = two_bits ? ERR_DOUBLE : ERR_SINGLE;
      model_error[set][second] = ERR_SINGLE;
      script.push_back(script_header(set, tag_pool[below(TAG_POOL)], ACT_AUTO));
      run_headers(0);
    end
    cfg_inject_pct = inject_pct;
  endtask

  // Tests
  task automatic test_walk();
    scan_all_sets();
    run_headers(40 * SF_SETS);
    generate_more = 1'b1;
    for (int i = 0; i < 100; i++) step();
    generate_more = 1'b0;
    reset_and_walk();
    scan_all_sets();
    require(seen_alloc, 10, "allocation before the second walk");
  endtask

  task automatic test_random();
    cfg_pin_mode   = PIN_SPARSE;
    cfg_inject_pct = 2;
    cfg_double_pct = 30;
    cfg_wide_bits  = 8;
    run_headers(4000);
    require(seen_hit, 100, "hit written");
    require(seen_alloc, 100, "allocation");
    require(seen_corrected + seen_uncorrectable, 5, "ECC event");
  endtask

  task automatic test_same_set();
    int base = below(SF_SETS);
    set_pool.push_back(base);
    set_pool.push_back(base);
    set_pool.push_back(base);
    set_pool.push_back((base + SF_BANKS) % SF_SETS);
    set_pool.push_back(base ^ 1);
    cfg_lookup_pct = 95;
    cfg_hold_pct   = 25;
    cfg_pin_mode   = PIN_SPARSE;
    run_headers(3000);
    require(seen_bypass_s2, 20, "S4 row bypassed into S3");
    require(seen_held_forward, 5, "S4 row forwarded to a held S2");
    require(seen_s4_to_s1, 20, "S4 row forwarded to S1");
    require(seen_posted_hit, 20, "posted row taken by S1");
  endtask

  task automatic test_bank_conflict();
    int bank = below(SF_BANKS);
    for (int row = 0; row < SF_SETS / SF_BANKS; row++) set_pool.push_back(row * SF_BANKS + bank);
    cfg_lookup_pct = 95;
    cfg_hold_pct   = 5;
    cfg_pin_mode   = PIN_SPARSE;
    run_headers(3000);
    require(seen_posted_hit, 20, "posted row taken by S1");
    if (SF_SETS > SF_BANKS) begin
      require(seen_stall, 20, "S1 stall");
      require(seen_replace, 20, "posted row replaced");
    end
  endtask

  task automatic test_pins();
    cfg_pin_mode = PIN_HEAVY;
    for (int i = 0; i < 4; i++) set_pool.push_back(below(SF_SETS));
    run_headers(3000);
    require(seen_no_victim, 50, "no victim");
    require(seen_one_free, 50, "one unpinned way");
    require(seen_alloc, 50, "allocation");
  endtask

  task automatic test_ecc_single();
    cfg_pin_mode   = PIN_SPARSE;
    cfg_inject_pct = 20;
    cfg_double_pct = 0;
    cfg_wide_bits  = 0;
    for (int i = 0; i < 6; i++) set_pool.push_back(below(SF_SETS));
    run_headers(3000);
    corrupt_rows(10, 1'b0);
    require(seen_corrected, 50, "corrected error");
    require(seen_several, 10, "row with several errors");
    if (seen_uncorrectable != 0) fail("uncorrectable error without a double injection");
  endtask

  task automatic test_ecc_double_excl();
    int set = below(SF_SETS);
    tag_t tag = tag_pool[0];
    header_t h;
    int a = below(CODE_W);
    int b = (a + 1 + below(CODE_W - 1)) % CODE_W;

    // An Exclusive entry takes a double error as it is written
    h = script_header(set, tag, ACT_ALLOC_EXCL);
    h.inject = 1'b1;
    h.inject_double = 1'b1;
    h.inject_a = a;
    h.inject_b = b;
    script.push_back(h);
    run_headers(0);
    if (state_of(model_entry[set][0]) != SF_EXCL || model_error[set][0] != ERR_DOUBLE)
      fail("directed Exclusive entry did not take the double error in way 0");

    // Reported and left as BROKEN, then never a hit
    script.push_back(script_header(set, tag, ACT_NONE));
    run_headers(0);
    require(seen_uncorrectable, 1, "uncorrectable error");
    if (state_of(model_entry[set][0]) != SF_BROKEN) fail("way 0 not BROKEN after write back");
    script.push_back(script_header(set, tag, ACT_ALLOC_SHARED));
    run_headers(0);

    // Fill the other ways, then pin every way that is not BROKEN
    for (int i = 1; i < TAG_POOL; i++)
      script.push_back(script_header(set, tag_pool[i], ACT_ALLOC_SHARED));
    run_headers(0);
    for (int i = 0; i < 4; i++) begin
      h = script_header(set, tag_pool[below(TAG_POOL)], ACT_NONE);
      h.pin_mode = PIN_ALL_BUT_BROKEN;
      script.push_back(h);
    end
    run_headers(0);
    require(seen_no_victim, 4, "no victim beside a BROKEN way");
    require(seen_broken_tag, 2, "lookup of the lost tag");

    // Back-to-back traffic on the tainted set with more errors of both kinds
    set_pool.push_back(set);
    set_pool.push_back(set);
    set_pool.push_back((set + SF_BANKS) % SF_SETS);
    set_pool.push_back(set ^ 1);
    cfg_lookup_pct = 90;
    cfg_hold_pct   = 15;
    cfg_pin_mode   = PIN_SPARSE;
    cfg_inject_pct = 5;
    cfg_double_pct = 40;
    cfg_wide_bits  = 4;
    run_headers(1500);
    corrupt_rows(10, 1'b1);
    require(seen_tainted, 100, "tainted lookup");
    require(seen_several, 10, "row with several errors");
  endtask

  initial begin
    int sets;
    int seed;
    if (!$value$plusargs("sets=%d", sets)) sets = 16;
    active = sets == SF_SETS;
    if (active) begin
      if (!$value$plusargs("test=%s", test_name)) test_name = "sf_random";
      if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      rng_state = rng_state ^ (longint'(seed) * 64'hD6E8_FEB8_6659_FD93);
      for (int i = 0; i < 8; i++) void'(rnd());
      for (int i = 0; i < TAG_POOL; i++) tag_pool[i] = {rnd(), rnd()};

      cfg_lookup_pct = 80;
      cfg_hold_pct   = 15;
      cfg_pin_mode   = PIN_NONE;
      cfg_inject_pct = 0;
      cfg_double_pct = 0;
      cfg_wide_bits  = 0;
      watchdog_limit = 400000;

      fork
        forever #5 clk = !clk;
      join_none

      reset_and_walk();
      case (test_name)
        "sf_walk": test_walk();
        "sf_random": test_random();
        "sf_same_set": test_same_set();
        "sf_bank_conflict": test_bank_conflict();
        "sf_pins": test_pins();
        "sf_ecc_single": test_ecc_single();
        "sf_ecc_double_excl": test_ecc_double_excl();
        default: fail($sformatf("unknown test %s", test_name));
      endcase
      if (!failed) begin
        $display("sch_sf bench: %0d lookups, %0d hits written, %0d allocations, %0d stalls",
                 issued, seen_hit, seen_alloc, seen_stall);
        $display("sch_sf bench: forwards S4->S1 %0d, posted %0d, bypass %0d, held %0d",
                 seen_s4_to_s1, seen_posted_hit, seen_bypass_s2, seen_held_forward);
        $display("sch_sf bench: corrected %0d, uncorrectable %0d, injections %0d, no victim %0d",
                 seen_corrected, seen_uncorrectable, seen_inject, seen_no_victim);
        $display("TEST PASSED %s", report_name);
        $finish;
      end
    end
  end

endmodule
