// Case selection of the solver chain testbench

package rtm_iter_tb_cases;

  // Names given in +CASES=a,b, empty to run every case
  string wanted[$];
  bit parsed = 1'b0;
  bit seen[string];

  // Split the plusarg once
  function automatic void parse_cases();
    string list;
    string name;
    if (parsed) return;
    parsed = 1'b1;
    if (!$value$plusargs("CASES=%s", list)) return;
    name = "";
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (name.len() != 0) wanted.push_back(name);
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    if (name.len() != 0) wanted.push_back(name);
  endfunction

  // Tell whether a case runs and remember the names that matched. A name
  // ending in * selects every case that starts with the rest of it.
  function automatic bit case_selected(input string name);
    parse_cases();
    if (wanted.size() == 0) return 1'b1;
    foreach (wanted[i]) begin
      int stem;
      stem = wanted[i].len() - 1;
      if (wanted[i] == name || (stem >= 0 && wanted[i][stem] == "*" && name.len() >= stem &&
                                name.substr(0, stem - 1) == wanted[i].substr(0, stem - 1))) begin
        seen[wanted[i]] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count the requested names that matched no case
  function automatic int unmatched_cases();
    int count;
    parse_cases();
    count = 0;
    foreach (wanted[i]) begin
      if (!seen.exists(wanted[i])) begin
        $display("FAIL no case is named %s", wanted[i]);
        count++;
      end
    end
    return count;
  endfunction

endpackage
