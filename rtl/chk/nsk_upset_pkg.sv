// =============================================================================
// nsk_upset_pkg.sv : registry of voted registers for upset injection
// =============================================================================

package nsk_upset_pkg;

  // ===========================================================================
  // Copies and records
  // ===========================================================================

  typedef enum int {
    COPY_A = 0,
    COPY_B = 1,
    COPY_C = 2
  } copy_e;

  typedef struct {
    int    index;
    copy_e copy;
    int    bit_index;
  } flip_t;

  typedef struct {
    longint unsigned sim_time;
    int              index;
    copy_e           copy;
    int              bit_index;
  } flip_record_t;

  // ===========================================================================
  // Registry
  // ===========================================================================

  class registry;

    static string        names            [$];
    static int           widths           [$];
    static int           events           [$];
    static flip_t        queued           [$];
    static flip_record_t log              [$];
    static int           pending               = 0;
    static int           injections            = 0;
    static int           single_injections     = 0;
    static int           multi_injections      = 0;

    static function int add(input string name, input int width);
      names.push_back(name);
      widths.push_back(width);
      events.push_back(0);
      return names.size() - 1;
    endfunction

    static function int size();
      return names.size();
    endfunction

    static function string name(input int index);
      return names[index];
    endfunction

    static function int width(input int index);
      return widths[index];
    endfunction

    // Exact hierarchical name, or -1
    static function int find(input string name);
      foreach (names[i]) if (names[i] == name) return i;
      return -1;
    endfunction

    // Every index whose name contains the text
    static function void match(input string text, ref int found[$]);
      found.delete();
      foreach (names[i]) begin
        for (int start = 0; start + text.len() <= names[i].len(); start++) begin
          if (names[i].substr(start, start + text.len() - 1) == text) begin
            found.push_back(i);
            break;
          end
        end
      end
    endfunction

    // Queues a flip of one bit of one copy. Returns 0 and queues nothing for
    // a bad argument.
    static function bit flip(input int index, input copy_e copy, input int bit_index);
      if (index < 0 || index >= names.size()) return 1'b0;
      if (bit_index < 0 || bit_index >= widths[index]) return 1'b0;
      queued.push_back('{index, copy, bit_index});
      pending++;
      return 1'b1;
    endfunction

    // Flips queued for one register
    static function void take(input int index, ref flip_t found[$]);
      found.delete();
      for (int i = queued.size() - 1; i >= 0; i--) begin
        if (queued[i].index == index) begin
          found.push_back(queued[i]);
          queued.delete(i);
          pending--;
        end
      end
    endfunction

    // Log of one injection event, after the checker has flipped the copies
    static function void applied(input int index, input flip_t done[$], input int copies_hit);
      foreach (done[i]) log.push_back('{$time, index, done[i].copy, done[i].bit_index});
      events[index]++;
      injections++;
      if (copies_hit == 1) single_injections++;
      else multi_injections++;
    endfunction

  endclass

endpackage
