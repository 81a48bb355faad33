  // Test plan cover points

  bit cover_reached[string];

  // Print a cover point once per run, for the coverage report
  function automatic void cover_point(input string name);
    if (cover_reached.exists(name)) return;
    cover_reached[name] = 1'b1;
    $display("COVER %s", name);
  endfunction
