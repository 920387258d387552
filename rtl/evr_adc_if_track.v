module evr_adc_if_track #(
    parameter integer PTR_W  = 1,
    parameter integer TIME_W = 5,
    parameter integer DATA_W = 1,
    parameter integer TAGGED = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [           TIME_W-1:0] tick_i,
    input  wire [           TIME_W-1:0] timeout_i,
    input  wire                         push_i,
    input  wire [           DATA_W-1:0] push_data_i,
    input  wire                         valid_i,
    input  wire [           DATA_W-1:0] tag_i,
    output wire [           DATA_W-1:0] head_data_o,
    output wire                         accept_o,
    output wire [       (1<<PTR_W)-1:0] lost_o,
    output wire [       (1<<PTR_W)-1:0] charge_o,
    output wire [(1<<PTR_W)*DATA_W-1:0] entry_data_o,
    output wire                         miss_o,
    output wire                         wrong_o,
    output wire                         expire_o
);

  localparam integer DEPTH = 1 << PTR_W;
  localparam integer TAGS = (TAGGED != 0) ? (1 << DATA_W) : 1;
  localparam [DEPTH-1:0] ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};

  // bit i is set when any bit of the vector at or below i is set
  function [DEPTH-1:0] up_to;
    input [DEPTH-1:0] vector;
    integer step;
    begin
      up_to = vector;
      for (step = 1; step < DEPTH; step = step * 2) begin
        up_to = up_to | (up_to << step);
      end
    end
  endfunction

  // lowest set bit, as a one-hot vector
  function [DEPTH-1:0] first_of;
    input [DEPTH-1:0] vector;
    begin
      first_of = vector & ~(up_to(vector) << 1);
    end
  endfunction

  // outstanding starts in a ring, oldest at rd_ptr_q
  reg     [TIME_W-1:0] time_q             [0:DEPTH-1];
  reg     [DATA_W-1:0] data_q             [0:DEPTH-1];
  reg     [ DEPTH-1:0] charged_q;
  reg     [ PTR_W-1:0] wr_ptr_q;
  reg     [ PTR_W-1:0] rd_ptr_q;
  reg     [   PTR_W:0] count_q;

  wire    [TIME_W-1:0] head_age;
  wire                 pending;
  wire                 sample;
  reg     [TIME_W-1:0] time_by_age        [0:DEPTH-1];
  reg     [DATA_W-1:0] data_by_age        [0:DEPTH-1];
  reg     [TIME_W-1:0] stamp_by_age       [0:DEPTH-1];
  reg     [ DEPTH-1:0] live;
  reg     [ DEPTH-1:0] charged_by_age;
  reg     [ DEPTH-1:0] free_by_age;
  reg     [ DEPTH-1:0] timed_by_age;
  reg     [ DEPTH-1:0] lat_by_age;
  reg     [ DEPTH-1:0] cand_by_age;
  reg     [ DEPTH-1:0] young_match_by_age;
  integer              i;
  integer              v;

  // learnt latency, its two candidates and the first-sample state
  // each age is held as the start time that has that age in the current clock, which the
  // free-running tick makes one larger every clock, so no entry forms its own age for the
  // compares and no subtract lies in front of the match rules
  reg     [TIME_W-1:0] lat_time_q;
  reg                  lat_known_q;
  reg     [TIME_W-1:0] cand_time_q;
  reg                  cand_known_q;
  reg     [TIME_W-1:0] young_time_q;
  reg                  young_known_q;
  reg                  first_q;
  reg                  hold_q;
  reg                  repeat_q;
  reg     [TIME_W-1:0] repeat_time_q;
  reg     [DATA_W-1:0] repeat_data_q;

  assign pending = (count_q != {(PTR_W + 1) {1'b0}});
  assign sample  = valid_i & pending;

  // entries seen from the oldest
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      live[i] = (i[PTR_W:0] < count_q);
      time_by_age[i] = time_q[rd_ptr_q+i[PTR_W-1:0]];
      data_by_age[i] = data_q[rd_ptr_q+i[PTR_W-1:0]];
      charged_by_age[i] = charged_q[rd_ptr_q+i[PTR_W-1:0]];
    end
  end

  assign head_data_o = data_by_age[0];

  // per-entry compares from registers
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      stamp_by_age[i] = time_by_age[i] + 1'b1;
      free_by_age[i] = live[i] & ~charged_by_age[i];
      lat_by_age[i] = (time_by_age[i] == lat_time_q);
      cand_by_age[i] = (time_by_age[i] == cand_time_q);
      young_match_by_age[i] = (time_by_age[i] == young_time_q);
      timed_by_age[i] = (TAGGED != 0) & lat_known_q & live[i] & lat_by_age[i];
    end
  end

  assign head_age = tick_i - time_by_age[0];

  // start at LAT and the oldest uncharged start
  wire [DEPTH-1:0] timed_up_to;
  wire [DEPTH-1:0] timed_pick;
  wire [DEPTH-1:0] older_than_timed;
  wire [DEPTH-1:0] younger_than_timed;
  wire [DEPTH-1:0] first_free;
  wire any_timed;
  wire any_free;

  assign timed_up_to = up_to(timed_by_age);
  assign timed_pick = timed_by_age & ~(timed_up_to << 1);
  assign any_timed = timed_up_to[DEPTH-1];
  assign first_free = first_of(free_by_age);
  assign any_free = |free_by_age;

  // with no start at LAT every position but the oldest counts as younger
  assign older_than_timed = any_timed ? ~timed_up_to : {DEPTH{1'b0}};
  assign younger_than_timed = any_timed ? (timed_up_to << 1) : ~ONE;

  // tag-dependent picks, formed for every tag value from registers
  // the tag arrives late in the clock, so it only selects among these at the end
  reg [DEPTH-1:0] first_hit_by_tag[0:TAGS-1];
  reg [DEPTH-1:0] hit_below_by_tag[0:TAGS-1];
  reg [DEPTH-1:0] first_free_hit_by_tag[0:TAGS-1];
  reg [DEPTH-1:0] free_hit_below_by_tag[0:TAGS-1];
  reg [DEPTH-1:0] young_pick_by_tag[0:TAGS-1];
  reg [TAGS-1:0] any_hit_by_tag;
  reg [TAGS-1:0] any_free_hit_by_tag;
  reg [TAGS-1:0] older_hit_by_tag;
  reg [TAGS-1:0] older_free_hit_by_tag;
  reg [TAGS-1:0] other_by_tag;
  reg [TAGS-1:0] timed_good_by_tag;
  reg [TAGS-1:0] any_young_by_tag;
  reg [TAGS-1:0] first_good_by_tag;
  reg [TAGS-1:0] first_second_by_tag;

  always @(*) begin : tag_picks
    reg [DEPTH-1:0] equal_by_age;
    reg [DEPTH-1:0] hit_by_age;
    reg [DEPTH-1:0] free_hit_by_age;
    reg [DEPTH-1:0] young_by_age;
    reg [DEPTH-1:0] hit_up_to;
    reg [DEPTH-1:0] free_hit_up_to;

    for (v = 0; v < TAGS; v = v + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        equal_by_age[i] = (TAGGED == 0) | (data_by_age[i] == v[DATA_W-1:0]);
      end
      hit_by_age = live & equal_by_age;
      free_hit_by_age = hit_by_age & ~charged_by_age;
      young_by_age = hit_by_age & younger_than_timed;
      hit_up_to = up_to(hit_by_age);
      free_hit_up_to = up_to(free_hit_by_age);

      // oldest match, oldest uncharged match and oldest match younger than the start at LAT
      first_hit_by_tag[v] = hit_by_age & ~(hit_up_to << 1);
      hit_below_by_tag[v] = ~hit_up_to;
      first_free_hit_by_tag[v] = free_hit_by_age & ~(free_hit_up_to << 1);
      free_hit_below_by_tag[v] = ~free_hit_up_to;
      young_pick_by_tag[v] = first_of(young_by_age);
      any_hit_by_tag[v] = hit_up_to[DEPTH-1];
      any_free_hit_by_tag[v] = free_hit_up_to[DEPTH-1];
      any_young_by_tag[v] = |young_by_age;

      // matches older than the start at LAT, and uncharged older starts of another phase
      older_hit_by_tag[v] = |(hit_by_age & older_than_timed);
      older_free_hit_by_tag[v] = |(free_hit_by_age & older_than_timed);
      other_by_tag[v] = |(free_by_age & ~equal_by_age & older_than_timed);

      timed_good_by_tag[v] = |(timed_pick & equal_by_age);
      first_good_by_tag[v] = hit_by_age[0];
      first_second_by_tag[v] = ~hit_by_age[0] & hit_by_age[1];
    end
  end

  // tag select
  reg [TAGS-1:0] tag_select;
  reg [DEPTH-1:0] first_hit;
  reg [DEPTH-1:0] hit_below;
  reg [DEPTH-1:0] first_free_hit;
  reg [DEPTH-1:0] free_hit_below;
  reg [DEPTH-1:0] young_pick;
  reg any_hit;
  reg any_free_hit;
  reg older_hit;
  reg older_free_hit;
  reg any_other;
  reg timed_good;
  reg any_young;
  reg first_good;
  reg first_second;

  always @(*) begin
    first_hit      = {DEPTH{1'b0}};
    hit_below      = {DEPTH{1'b0}};
    first_free_hit = {DEPTH{1'b0}};
    free_hit_below = {DEPTH{1'b0}};
    young_pick     = {DEPTH{1'b0}};
    any_hit        = 1'b0;
    any_free_hit   = 1'b0;
    older_hit      = 1'b0;
    older_free_hit = 1'b0;
    any_other      = 1'b0;
    timed_good     = 1'b0;
    any_young      = 1'b0;
    first_good     = 1'b0;
    first_second   = 1'b0;
    for (v = 0; v < TAGS; v = v + 1) begin
      tag_select[v]  = (TAGGED == 0) | (tag_i == v[DATA_W-1:0]);
      first_hit      = first_hit | ({DEPTH{tag_select[v]}} & first_hit_by_tag[v]);
      hit_below      = hit_below | ({DEPTH{tag_select[v]}} & hit_below_by_tag[v]);
      first_free_hit = first_free_hit | ({DEPTH{tag_select[v]}} & first_free_hit_by_tag[v]);
      free_hit_below = free_hit_below | ({DEPTH{tag_select[v]}} & free_hit_below_by_tag[v]);
      young_pick     = young_pick | ({DEPTH{tag_select[v]}} & young_pick_by_tag[v]);
      any_hit        = any_hit | (tag_select[v] & any_hit_by_tag[v]);
      any_free_hit   = any_free_hit | (tag_select[v] & any_free_hit_by_tag[v]);
      older_hit      = older_hit | (tag_select[v] & older_hit_by_tag[v]);
      older_free_hit = older_free_hit | (tag_select[v] & older_free_hit_by_tag[v]);
      any_other      = any_other | (tag_select[v] & other_by_tag[v]);
      timed_good     = timed_good | (tag_select[v] & timed_good_by_tag[v]);
      any_young      = any_young | (tag_select[v] & any_young_by_tag[v]);
      first_good     = first_good | (tag_select[v] & first_good_by_tag[v]);
      first_second   = first_second | (tag_select[v] & first_second_by_tag[v]);
    end
  end

  // match rules
  wire timed;
  wire late_round;
  wire repeat_ok;
  wire first_sample;
  wire untimed;
  wire take_timed;
  wire take_late;
  wire take_older;
  wire take_first;
  wire take_untimed;
  wire repeat_take;
  wire answer;
  wire wrong;
  wire miss;
  wire expiring;
  wire charge;
  wire head_silent;
  wire use_free;
  wire [DEPTH-1:0] below_taken;
  wire [DEPTH-1:0] charge_pick;
  wire [DEPTH-1:0] lost_mask;

  assign first_sample = (TAGGED != 0) & first_q;
  assign timed = (TAGGED != 0) & ~first_q & any_timed;
  assign untimed = ~first_sample & ~timed;
  assign late_round = older_free_hit & (any_other | ~hold_q);
  assign repeat_ok = (TAGGED != 0) & repeat_q & (repeat_data_q == tag_i);

  assign take_timed = sample & timed & timed_good & ~late_round;
  assign take_late = sample & timed & timed_good & late_round;
  assign take_older = sample & timed & ~timed_good & older_hit;
  assign take_first = sample & first_sample & (first_good | first_second);
  assign take_untimed = sample & untimed & any_hit;
  assign repeat_take = sample & repeat_ok &
      ((timed & ~timed_good & ~older_hit) | (untimed & ~any_hit));
  assign answer = take_timed | take_late | take_older | take_first | take_untimed;
  assign wrong = sample & timed & ~timed_good & ~older_hit & ~repeat_ok;
  assign miss = sample & ~answer & ~repeat_take & ~wrong;

  // the answered start: the start at LAT, the oldest uncharged match or the oldest match
  // (a first sample answers the oldest match among the two oldest starts)
  assign use_free = any_free_hit & ~take_timed & ~take_older & ~take_first;
  assign below_taken = take_timed ? older_than_timed : (use_free ? free_hit_below : hit_below);

  // lost starts, leaving out charged ones, which were counted when charged
  assign lost_mask = answer ? (below_taken & ~charged_by_age) : {DEPTH{1'b0}};

  // a wrong sample charges the start at LAT, a miss the oldest uncharged start
  assign charge = wrong | (miss & any_free);
  assign charge_pick = wrong ? timed_pick : (charge ? first_free : {DEPTH{1'b0}});

  // a charged head leaves at its timeout with no cause
  assign expiring = pending & ~answer & (head_age >= timeout_i);
  assign head_silent = charged_by_age[0] | charge_pick[0];

  assign accept_o = answer | repeat_take;
  assign lost_o = lost_mask;
  assign charge_o = charge_pick;

  genvar g;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      assign entry_data_o[g*DATA_W+:DATA_W] = data_by_age[g];
    end
  endgenerate

  assign miss_o   = miss;
  assign wrong_o  = wrong;
  assign expire_o = expiring & ~head_silent;

  // start times of the picked starts one clock on, selected after the rules
  reg [TIME_W-1:0] hit_stamp;
  reg [TIME_W-1:0] free_hit_stamp;
  reg [TIME_W-1:0] timed_stamp;
  reg [TIME_W-1:0] young_stamp;
  wire [TIME_W-1:0] repeat_stamp;
  wire [TIME_W-1:0] taken_stamp;
  wire [TIME_W-1:0] tag_stamp;
  wire taken_confirm;
  wire taken_at_lat;
  wire tag_confirm;
  wire tag_at_lat;
  wire young_confirm;

  always @(*) begin
    hit_stamp      = {TIME_W{1'b0}};
    free_hit_stamp = {TIME_W{1'b0}};
    timed_stamp    = {TIME_W{1'b0}};
    young_stamp    = {TIME_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      hit_stamp      = hit_stamp | ({TIME_W{first_hit[i]}} & stamp_by_age[i]);
      free_hit_stamp = free_hit_stamp | ({TIME_W{first_free_hit[i]}} & stamp_by_age[i]);
      timed_stamp    = timed_stamp | ({TIME_W{timed_pick[i]}} & stamp_by_age[i]);
      young_stamp    = young_stamp | ({TIME_W{young_pick[i]}} & stamp_by_age[i]);
    end
  end

  assign repeat_stamp = repeat_time_q + 1'b1;
  assign taken_stamp = take_timed ? timed_stamp : (use_free ? free_hit_stamp : hit_stamp);
  assign taken_confirm = take_timed ? |(timed_pick & cand_by_age) :
      (use_free ? |(first_free_hit & cand_by_age) : |(first_hit & cand_by_age));
  assign taken_at_lat = take_timed ? |(timed_pick & lat_by_age) :
      (use_free ? |(first_free_hit & lat_by_age) : |(first_hit & lat_by_age));

  assign tag_stamp = repeat_take ? repeat_stamp : taken_stamp;
  assign tag_confirm = cand_known_q & (repeat_take ? (cand_time_q == repeat_time_q) : taken_confirm);
  assign tag_at_lat = repeat_take ? (repeat_time_q == lat_time_q) : taken_at_lat;
  assign young_confirm = any_young & young_known_q & (|(young_pick & young_match_by_age));

  // latency updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_time_q    <= {TIME_W{1'b0}};
      lat_known_q   <= 1'b0;
      cand_time_q   <= {TIME_W{1'b0}};
      cand_known_q  <= 1'b0;
      young_time_q  <= {TIME_W{1'b0}};
      young_known_q <= 1'b0;
    end else if ((TAGGED != 0) && sample) begin
      if (take_first || take_untimed) begin
        lat_time_q  <= taken_stamp;
        lat_known_q <= 1'b1;
      end else if ((take_late || take_older || repeat_take) && tag_confirm) begin
        lat_time_q <= tag_stamp;
      end else if (wrong && young_confirm) begin
        lat_time_q <= young_stamp;
      end else begin
        lat_time_q <= lat_time_q + 1'b1;
      end
      cand_time_q   <= tag_stamp;
      cand_known_q  <= (take_late || take_older || repeat_take) && !tag_confirm && !tag_at_lat;
      young_time_q  <= young_stamp;
      young_known_q <= wrong && any_young && !young_confirm;
    end else begin
      lat_time_q   <= lat_time_q + 1'b1;
      cand_time_q  <= cand_time_q + 1'b1;
      young_time_q <= young_time_q + 1'b1;
    end
  end

  // a one-phase pass over older starts is held for one sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if ((TAGGED != 0) && sample) begin
      hold_q <= take_late && !any_other;
    end
  end

  // the second sample after reset may repeat the start that the first one answered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q       <= 1'b1;
      repeat_q      <= 1'b0;
      repeat_time_q <= {TIME_W{1'b0}};
      repeat_data_q <= {DATA_W{1'b0}};
    end else if ((TAGGED != 0) && sample) begin
      first_q       <= 1'b0;
      repeat_q      <= take_first && first_second;
      repeat_time_q <= time_by_age[1];
      repeat_data_q <= data_by_age[1];
    end
  end

  // the two starts that a sample can charge, in ring order
  // both come from registers, so the late rules only choose between them
  reg  [DEPTH-1:0] timed_slot;
  reg  [DEPTH-1:0] free_slot;
  wire [DEPTH-1:0] charge_slot;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      timed_slot[i] = timed_pick[i[PTR_W-1:0]-rd_ptr_q];
      free_slot[i]  = first_free[i[PTR_W-1:0]-rd_ptr_q];
    end
  end

  assign charge_slot = ({DEPTH{wrong}} & timed_slot) | ({DEPTH{miss & any_free}} & free_slot);

  // the answered start and every older one leave
  // the read pointer and the count are formed for each of the three picks beside the
  // rules, so the rules only select a result and no adder follows them
  reg  [PTR_W-1:0] timed_index;
  reg  [PTR_W-1:0] free_hit_index;
  reg  [PTR_W-1:0] hit_index;
  wire [PTR_W-1:0] rd_plus;
  wire [  PTR_W:0] count_step;
  reg  [PTR_W-1:0] rd_next;
  reg  [  PTR_W:0] count_next;

  always @(*) begin
    timed_index    = {PTR_W{1'b0}};
    free_hit_index = {PTR_W{1'b0}};
    hit_index      = {PTR_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      timed_index    = timed_index | ({PTR_W{timed_pick[i]}} & i[PTR_W-1:0]);
      free_hit_index = free_hit_index | ({PTR_W{first_free_hit[i]}} & i[PTR_W-1:0]);
      hit_index      = hit_index | ({PTR_W{first_hit[i]}} & i[PTR_W-1:0]);
    end
  end

  assign rd_plus = rd_ptr_q + 1'b1;
  assign count_step = count_q + {{PTR_W{1'b0}}, push_i};

  // count minus index minus one is the count plus the inverted index
  always @(*) begin
    if (take_timed) begin
      rd_next    = rd_plus + timed_index;
      count_next = count_step + {1'b1, ~timed_index};
    end else if (answer && use_free) begin
      rd_next    = rd_plus + free_hit_index;
      count_next = count_step + {1'b1, ~free_hit_index};
    end else if (answer) begin
      rd_next    = rd_plus + hit_index;
      count_next = count_step + {1'b1, ~hit_index};
    end else if (expiring) begin
      rd_next    = rd_plus;
      count_next = count_step - 1'b1;
    end else begin
      rd_next    = rd_ptr_q;
      count_next = count_step;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= {PTR_W{1'b0}};
      rd_ptr_q  <= {PTR_W{1'b0}};
      count_q   <= {(PTR_W + 1) {1'b0}};
      charged_q <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        time_q[i] <= {TIME_W{1'b0}};
        data_q[i] <= {DATA_W{1'b0}};
      end
    end else begin
      charged_q <= charged_q | charge_slot;
      if (push_i) begin
        time_q[wr_ptr_q]    <= tick_i;
        data_q[wr_ptr_q]    <= push_data_i;
        charged_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q            <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_next;
      count_q  <= count_next;
    end
  end

endmodule
