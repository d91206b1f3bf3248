// Behavioural model of the DTCM words: the value history of every word written, by cycle.
package dmem_model_pkg;

  typedef struct {
    int      stamp;  // cycle whose clock edge wrote the value
    logic [15:0] value;
  } entry_t;

  class dmem_model;
    int unsigned words;
    int unsigned keep;  // cycles of history kept behind the newest write
    entry_t history[int][$];

    function new(int unsigned words_in, int unsigned keep_in);
      words = words_in;
      keep  = keep_in;
    endfunction

    // A write at the clock edge that ends cycle stamp
    function void write(int unsigned word, logic [15:0] value, int stamp);
      entry_t entry;
      entry.stamp = stamp;
      entry.value = value;
      history[word].push_back(entry);
      while (history[word].size() > 1 && history[word][1].stamp + int'(keep) < stamp) begin
        void'(history[word].pop_front());
      end
    endfunction

    // Value seen by a read made in cycle stamp, which sees the writes of earlier cycles.
    // Words never written hold zero.
    function logic [15:0] value_at(int unsigned word, int stamp);
      logic [15:0] value;
      value = '0;
      if (history.exists(word)) begin
        foreach (history[word][index]) begin
          if (history[word][index].stamp < stamp) begin
            value = history[word][index].value;
          end
        end
      end
      return value;
    endfunction

    function logic [15:0] current(int unsigned word);
      return value_at(word, 32'h7fff_ffff);
    endfunction

    // A read made in one cycle from first to last returned data: both words of a 32-bit read
    // must come from that one cycle
    function bit read_fits(int unsigned word, bit wide, logic [31:0] data, int first,
                           int last);
      int unsigned low;
      low = wide ? word & ~1 : word;
      for (int stamp = first; stamp <= last; stamp++) begin
        if (value_at(low, stamp) == data[15:0] && (!wide || value_at(low | 1, stamp) ==
                                                   data[31:16])) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
