// Stimulus and dump files of the accuracy scripts

typedef struct {
  string kind;
  bit [11:0] addr;
  bit [63:0] data;
  int cycles;
} nbf_flow_stim_item_t;

class nbf_flow_stim;
  nbf_flow_stim_item_t items[$];

  // One item a line: W addr data, R addr, D tdata, E tdata, I cycles; # starts a comment
  function bit load(string path);
    int fd = $fopen(path, "r");
    int line_no = 0;
    if (fd == 0) begin
      nbf_flow_log::error($sformatf("stimulus: cannot open %s", path));
      return 1'b0;
    end
    while (!$feof(
        fd
    )) begin
      string text;
      nbf_flow_stim_item_t it;
      int n;
      string k;
      void'($fgets(text, fd));
      line_no++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      k = text.substr(0, 0);
      it.kind = k;
      case (k)
        "W": n = $sscanf(text, "W %h %h", it.addr, it.data);
        "R": n = $sscanf(text, "R %h", it.addr) + 1;
        "D": n = $sscanf(text, "D %h", it.data) + 1;
        "E": n = $sscanf(text, "E %h", it.data) + 1;
        "I": n = $sscanf(text, "I %d", it.cycles) + 1;
        default: n = 0;
      endcase
      if (n != 2) begin
        nbf_flow_log::error($sformatf(
                            "stimulus: %s line %0d not understood: %s", path, line_no, text));
        $fclose(fd);
        return 1'b0;
      end
      items.push_back(it);
    end
    $fclose(fd);
    return 1'b1;
  endfunction
endclass
