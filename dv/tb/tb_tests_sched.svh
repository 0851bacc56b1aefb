// LAUNCH ORDER UNDER A TIGHT BUDGET
class test_launch_order extends tb_test;
  virtual task body();
    standard_setup();

    // cluster 1 holds the longer memory, so it is critical and goes first despite its index
    check_order(tb_env::number(0, 0), tb_env::number(1, 0), 20);

    // cluster 0 holds the longer memory and has more group time left
    check_order(tb_env::number(1, 2), tb_env::number(0, 2), 25);
  endtask

  // The budget fits either memory but not both, so the cluster picked first runs alone and
  // the other one waits for it.
  task check_order(int shorter, int longer, int budget);
    longint unsigned first_long;
    longint unsigned last_long;
    longint unsigned first_short;
    longint unsigned last_short;
    string text = $sformatf("budget %0d, memories %s and %s", budget, tb_scoreboard::mem_name(longer),
                            tb_scoreboard::mem_name(shorter));

    env.check(env.entry_of(longer).addr_bits > env.entry_of(shorter).addr_bits, {text, ": scenario needs a longer memory"});
    env.check(int'(env.entry_of(longer).weight) + int'(env.entry_of(shorter).weight) > budget &&
              int'(env.entry_of(longer).weight) <= budget && int'(env.entry_of(shorter).weight) <= budget,
              {text, ": each memory must fit the budget alone, never both"});
    env.set_budget(budget);
    env.enable_only('{shorter, longer});
    run_and_check_bounded(CTRL_ARRAY);

    group_span(longer, first_long, last_long);
    group_span(shorter, first_short, last_short);
    env.check(first_long != 0 && first_short != 0, {text, ": a memory saw no test operation"});
    env.check(last_long < first_short, $sformatf("%s: longer memory runs from cycle %0d to %0d, shorter from %0d",
                                                 text, first_long, last_long, first_short));
    $display("[%0d] %s: longer memory from cycle %0d, shorter from %0d", cycle, text, first_long, first_short);
  endtask

  function void group_span(int num, output longint unsigned first, output longint unsigned last);
    first = 0;
    last = 0;
    foreach (srams[num].ops[k])
      if (srams[num].ops[k].in_group) begin
        if (first == 0) first = srams[num].ops[k].cycle;
        last = srams[num].ops[k].cycle;
      end
  endfunction
endclass

// REAL-POWER CHECK
// A DN_LAUNCH injected behind the hub's back runs a group with no reservation, so the check at
// the collars must report power above the budget, and the hub must take the stray UP_DONE as a
// link fault. The reported cycles are then taken back, so only a silent check fails the test.
class test_power_check extends tb_test;
  virtual task body();
    int num = tb_env::number(0, 0);
    type_entry_t e = env.entry_of(num);
    dn_launch_t launch = '0;
    bit [LINK_PAYLOAD_W-1:0] payload = '0;
    link_beat_t beats[$];
    link_beat_t beat;
    tb_message_t seen[$];
    int earlier;
    int waited = 0;
    bit done = 0;
    bit [31:0] word;

    standard_setup(int'(e.weight) - 1);
    env.enable_only('{num});
    env.idle(200);

    launch.entry = e;
    launch.phases.array = 1'b1;
    launch.lane_valid = 4'b0001;
    launch.lane_mem[0] = MEM_IDX_W'(num % MAX_MEMS);
    payload[$bits(dn_launch_t)-1:0] = launch;
    beat.first = 1'b1;
    beat.data = {DN_LAUNCH, payload[LINK_HEAD_W-1:0]};
    beats.push_back(beat);
    beat.first = 1'b0;
    beat.data = payload[LINK_HEAD_W+:LINK_BODY_W];
    beats.push_back(beat);

    earlier = tb_power_pkg::violations;
    env.inject_beats(0, 0, beats);
    while (!done && waited < 50_000) begin
      env.idle(100);
      waited += 100;
      messages(up_log[0], seen);
      foreach (seen[k]) if (seen[k].op == int'(UP_DONE)) done = 1;
    end
    env.check(done, "no UP_DONE for the injected launch");
    env.check(tb_power_pkg::violations > earlier, $sformatf(
              "real-power check silent while memory %s of weight %0d ran under budget %0d",
              tb_scoreboard::mem_name(num), e.weight, int'(e.weight) - 1));
    $display("[%0d] real-power check reported %0d cycles, first at %s", cycle, tb_power_pkg::violations - earlier,
             tb_power_pkg::first_violation);
    tb_power_pkg::violations = earlier;
    tb_power_pkg::first_violation = "";

    env.idle(20);
    env.apb.read(REG_ERROR, word);
    env.check(word[3:0] == ERR_LINK, $sformatf("ERROR %0d after a stray UP_DONE, expected %0d", word[3:0], ERR_LINK));
    env.apb.read(REG_LINK_FAULT, word);
    env.check(word[0], "LINK_FAULT clear after a stray UP_DONE");
    env.apb.write(REG_ERROR, 32'h0);
  endtask
endclass
