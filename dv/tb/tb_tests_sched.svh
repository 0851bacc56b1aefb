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
    run_and_check(CTRL_ARRAY);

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
