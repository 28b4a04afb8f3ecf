// =============================================================================
// nsk_ref_figure.svh : collector of one measured figure
// =============================================================================

class nsk_ref_figure;

  string name;
  string unit;
  real   values[$];

  function new(string figure_name, string figure_unit);
    name = figure_name;
    unit = figure_unit;
  endfunction

  function void add(real value);
    values.push_back(value);
  endfunction

  function int count();
    return values.size();
  endfunction

  function real minimum();
    real result;
    if (values.size() == 0) return 0.0;
    result = values[0];
    foreach (values[i]) if (values[i] < result) result = values[i];
    return result;
  endfunction

  function real maximum();
    real result;
    if (values.size() == 0) return 0.0;
    result = values[0];
    foreach (values[i]) if (values[i] > result) result = values[i];
    return result;
  endfunction

  function real mean();
    real sum;
    if (values.size() == 0) return 0.0;
    sum = 0.0;
    foreach (values[i]) sum += values[i];
    return sum / values.size();
  endfunction

  function real spread();
    return maximum() - minimum();
  endfunction

  // Nearest-rank percentile
  function real percentile(real percent);
    real sorted[$];
    int  rank;
    if (values.size() == 0) return 0.0;
    sorted = values;
    sorted.sort();
    rank = int'($ceil(percent / 100.0 * sorted.size()));
    if (rank < 1) rank = 1;
    if (rank > sorted.size()) rank = sorted.size();
    return sorted[rank-1];
  endfunction

  // One line for the test log
  function void report();
    $display("FIGURE %-28s n=%0d min=%0.3f max=%0.3f mean=%0.3f p99=%0.3f %s",
             name, count(), minimum(), maximum(), mean(), percentile(99.0), unit);
  endfunction

endclass
