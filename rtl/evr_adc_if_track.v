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

  reg     [TIME_W-1:0] time_q          [0:DEPTH-1];
  reg     [DATA_W-1:0] data_q          [0:DEPTH-1];
  reg     [ DEPTH-1:0] charged_q;
  reg     [ PTR_W-1:0] wr_ptr_q;
  reg     [ PTR_W-1:0] rd_ptr_q;
  reg     [   PTR_W:0] count_q;

  wire    [TIME_W-1:0] head_age;
  wire                 pending;
  wire                 sample;
  reg     [ DEPTH-1:0] live;
  reg     [ DEPTH-1:0] equal_by_age;
  reg     [ DEPTH-1:0] charged_by_age;
  reg     [TIME_W-1:0] age_by_age      [0:DEPTH-1];
  reg     [ DEPTH-1:0] hit_by_age;
  reg     [ DEPTH-1:0] free_hit_by_age;
  reg     [ DEPTH-1:0] free_by_age;
  reg     [ DEPTH-1:0] timed_by_age;
  reg     [ DEPTH-1:0] young_by_age;
  reg     [ DEPTH-1:0] other_by_age;
  reg     [ PTR_W-1:0] first_hit;
  reg     [ PTR_W-1:0] first_free_hit;
  reg     [ PTR_W-1:0] first_free;
  reg     [ PTR_W-1:0] timed_index;
  reg     [ PTR_W-1:0] young_index;
  wire                 any_hit;
  wire                 any_free_hit;
  wire                 any_free;
  wire                 any_timed;
  wire                 any_young;
  integer              i;

  // learnt latency, its two candidates and the first-sample state
  reg     [TIME_W-1:0] lat_q;
  reg                  lat_known_q;
  reg     [TIME_W-1:0] cand_q;
  reg                  cand_known_q;
  reg     [TIME_W-1:0] young_q;
  reg                  young_known_q;
  reg                  first_q;
  reg                  hold_q;
  reg                  repeat_q;
  reg     [TIME_W-1:0] repeat_time_q;
  reg     [DATA_W-1:0] repeat_data_q;

  assign pending = (count_q != {(PTR_W + 1) {1'b0}});
  assign sample = valid_i & pending;
  assign head_data_o = data_q[rd_ptr_q];
  assign head_age = tick_i - time_q[rd_ptr_q];

  // entries seen from the oldest
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      live[i] = (i[PTR_W:0] < count_q);
      equal_by_age[i] = (TAGGED == 0) | (data_q[rd_ptr_q+i[PTR_W-1:0]] == tag_i);
      charged_by_age[i] = charged_q[rd_ptr_q+i[PTR_W-1:0]];
      age_by_age[i] = tick_i - time_q[rd_ptr_q+i[PTR_W-1:0]];
      hit_by_age[i] = live[i] & equal_by_age[i];
      free_hit_by_age[i] = hit_by_age[i] & ~charged_by_age[i];
      free_by_age[i] = live[i] & ~charged_by_age[i];
      timed_by_age[i] = (TAGGED != 0) & lat_known_q & live[i] & (age_by_age[i] == lat_q);
    end
  end

  // oldest match, oldest uncharged match, oldest uncharged start and the start at LAT
  always @(*) begin
    first_hit = {PTR_W{1'b0}};
    first_free_hit = {PTR_W{1'b0}};
    first_free = {PTR_W{1'b0}};
    timed_index = {PTR_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (hit_by_age[i]) begin
        first_hit = i[PTR_W-1:0];
      end
      if (free_hit_by_age[i]) begin
        first_free_hit = i[PTR_W-1:0];
      end
      if (free_by_age[i]) begin
        first_free = i[PTR_W-1:0];
      end
      if (timed_by_age[i]) begin
        timed_index = i[PTR_W-1:0];
      end
    end
  end

  assign any_hit = |hit_by_age;
  assign any_free_hit = |free_hit_by_age;
  assign any_free = |free_by_age;
  assign any_timed = |timed_by_age;

  // oldest match younger than the start at LAT
  always @(*) begin
    young_index = {PTR_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      young_by_age[i] = hit_by_age[i] & (i[PTR_W-1:0] > timed_index);
      if (young_by_age[i]) begin
        young_index = i[PTR_W-1:0];
      end
    end
  end

  assign any_young = |young_by_age;

  // uncharged starts older than the start at LAT whose phase differs from the tag
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      other_by_age[i] = free_by_age[i] & ~equal_by_age[i] & (i[PTR_W-1:0] < timed_index);
    end
  end

  // match rules
  wire timed;
  wire timed_good;
  wire older_hit;
  wire late_round;
  wire repeat_ok;
  wire first_sample;
  wire first_good;
  wire first_second;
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
  wire [PTR_W-1:0] charge_index;
  wire head_silent;
  reg [PTR_W-1:0] taken;
  reg [DEPTH-1:0] lost_mask;
  wire [PTR_W:0] pop_count;

  assign first_sample = (TAGGED != 0) & first_q;
  assign timed = (TAGGED != 0) & ~first_q & any_timed;
  assign untimed = ~first_sample & ~timed;
  assign timed_good = equal_by_age[timed_index];
  assign older_hit = hit_by_age[first_hit] & (first_hit < timed_index);
  assign late_round = any_free_hit & (first_free_hit < timed_index) & ((|other_by_age) | ~hold_q);
  assign repeat_ok = (TAGGED != 0) & repeat_q & (repeat_data_q == tag_i);
  assign first_good = hit_by_age[0];
  assign first_second = ~first_good & hit_by_age[1];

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

  always @(*) begin
    if (take_timed) begin
      taken = timed_index;
    end else if (take_older) begin
      taken = first_hit;
    end else if (take_late) begin
      taken = first_free_hit;
    end else if (take_first) begin
      taken = {{(PTR_W - 1) {1'b0}}, first_second};
    end else if (any_free_hit) begin
      taken = first_free_hit;
    end else begin
      taken = first_hit;
    end
  end

  // lost starts, leaving out charged ones, which were counted when charged
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      lost_mask[i] = answer & (i[PTR_W-1:0] < taken) & ~charged_by_age[i];
    end
  end

  // a wrong sample charges the start at LAT, a miss the oldest uncharged start
  assign charge = wrong | (miss & any_free);
  assign charge_index = wrong ? timed_index : first_free;

  // a charged head leaves at its timeout with no cause
  assign expiring = pending & ~answer & (head_age >= timeout_i);
  assign head_silent = charged_by_age[0] | (charge & (charge_index == {PTR_W{1'b0}}));
  assign pop_count = answer ? ({1'b0, taken} + 1'b1) : {{PTR_W{1'b0}}, expiring};

  assign accept_o = answer | repeat_take;
  assign lost_o = lost_mask;

  // the charged start and the phase of every entry, from the oldest
  genvar g;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      localparam [PTR_W-1:0] POSITION = g;
      assign charge_o[g] = charge & (charge_index == POSITION);
      assign entry_data_o[g*DATA_W+:DATA_W] = data_q[rd_ptr_q+POSITION];
    end
  endgenerate

  assign miss_o   = miss;
  assign wrong_o  = wrong;
  assign expire_o = expiring & ~head_silent;

  // latency updates
  wire [TIME_W-1:0] taken_age;
  wire [TIME_W-1:0] tag_age;
  wire [TIME_W-1:0] young_age;
  wire tag_confirm;
  wire young_confirm;

  assign taken_age = age_by_age[taken];
  assign tag_age = repeat_take ? (tick_i - repeat_time_q) : taken_age;
  assign young_age = age_by_age[young_index];
  assign tag_confirm = cand_known_q & (cand_q == tag_age);
  assign young_confirm = any_young & young_known_q & (young_q == young_age);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_q         <= {TIME_W{1'b0}};
      lat_known_q   <= 1'b0;
      cand_q        <= {TIME_W{1'b0}};
      cand_known_q  <= 1'b0;
      young_q       <= {TIME_W{1'b0}};
      young_known_q <= 1'b0;
    end else if ((TAGGED != 0) && sample) begin
      if (take_first || take_untimed) begin
        lat_q       <= taken_age;
        lat_known_q <= 1'b1;
      end else if ((take_late || take_older || repeat_take) && tag_confirm) begin
        lat_q <= tag_age;
      end else if (wrong && young_confirm) begin
        lat_q <= young_age;
      end
      cand_q <= tag_age;
      cand_known_q  <= (take_late || take_older || repeat_take) && !tag_confirm && (tag_age != lat_q);
      young_q <= young_age;
      young_known_q <= wrong && any_young && !young_confirm;
    end
  end

  // a one-phase pass over older starts is held for one sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if ((TAGGED != 0) && sample) begin
      hold_q <= take_late && !(|other_by_age);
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
      repeat_time_q <= time_q[rd_ptr_q+1'b1];
      repeat_data_q <= data_q[rd_ptr_q+1'b1];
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
      if (charge) begin
        charged_q[rd_ptr_q+charge_index] <= 1'b1;
      end
      if (push_i) begin
        time_q[wr_ptr_q]    <= tick_i;
        data_q[wr_ptr_q]    <= push_data_i;
        charged_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q            <= wr_ptr_q + 1'b1;
      end
      rd_ptr_q <= rd_ptr_q + pop_count[PTR_W-1:0];
      count_q  <= count_q + {{PTR_W{1'b0}}, push_i} - pop_count;
    end
  end

endmodule
