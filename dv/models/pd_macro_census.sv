package pd_macro_census;

  int unsigned tiles[string];

  function automatic void add(string name);
    if (tiles.exists(name)) begin
      tiles[name]++;
    end else begin
      tiles[name] = 1;
    end
  endfunction

  function automatic int unsigned count(string name);
    return tiles.exists(name) ? tiles[name] : 0;
  endfunction

endpackage
