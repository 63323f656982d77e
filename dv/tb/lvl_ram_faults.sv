`timescale 1ps / 1ps
`include "lvl_ram_paths.svh"

module lvl_ram_faults
  import lvl_tb_pkg::*;
(
    input logic clk
);

  typedef struct {
    int way;
    int set;
    int index;
    bit value;
  } stuck_t;

  initial ram_faults_built = 1;

  // DATA HALVES
  for (genvar h = 0; h < 16; h++) begin : g_half
    localparam int B = h / 2;
    localparam int S = h % 2;

    stuck_t stuck[$];
    int written_word = -1;  // bank word written on the last rising edge
    bit written_check = 0;

    function automatic bit [38:0] read_word(int word);
      bit [38:0] value;
      int row = `LVL_RAM_DATA_ROW(word);
      if (`LVL_RAM_DATA_MACRO(word) == 0) value[31:0] = `LVL_RAM_DATA(B, S, 0).mem[row];
      else value[31:0] = `LVL_RAM_DATA(B, S, 1).mem[row];
      value[38:32] = `LVL_RAM_CHECK(B, S).mem[word][6:0];
      return value;
    endfunction

    function automatic void write_word(int word, bit [38:0] value);
      int row = `LVL_RAM_DATA_ROW(word);
      if (`LVL_RAM_DATA_MACRO(word) == 0) `LVL_RAM_DATA(B, S, 0).mem[row] = value[31:0];
      else `LVL_RAM_DATA(B, S, 1).mem[row] = value[31:0];
      `LVL_RAM_CHECK(B, S).mem[word][6:0] = value[38:32];
    endfunction

    function automatic void hold(stuck_t entry);
      bit [38:0] value = read_word({entry.way[2:0], entry.set[5:0]});
      value[entry.index] = entry.value;
      write_word({entry.way[2:0], entry.set[5:0]}, value);
    endfunction

    // write monitor: the check macro shares the data macros' address and write
    always @(posedge clk) begin
      written_word = -1;
      if (`LVL_RAM_CHECK(B, S).ce_in && `LVL_RAM_CHECK(B, S).we_in) begin
        written_word = int'(`LVL_RAM_CHECK(B, S).addr_in);
        if (ram_watch.exists(ram_data_key(h, written_word / 64, written_word % 64))) begin
          ram_writes[ram_data_key(h, written_word / 64, written_word % 64)]++;
          ram_write_at[ram_data_key(h, written_word / 64, written_word % 64)].push_back(cycle);
        end
      end
    end

    always @(negedge clk) begin
      // stuck bits come back after every write of their word
      if (written_word >= 0)
        foreach (stuck[i]) if ({stuck[i].way[2:0], stuck[i].set[5:0]} == written_word) hold(stuck[i]);

      while (ram_data_reqs[h].size() > 0) begin
        automatic ram_req_t req = ram_data_reqs[h].pop_front();
        automatic int word = {req.way[2:0], req.set[5:0]};
        automatic bit [38:0] value = read_word(word);
        case (req.op)
          RAM_FLIP: begin
            value[req.index] = ~value[req.index];
            write_word(word, value);
          end
          RAM_STUCK: begin
            stuck.push_back('{way: req.way, set: req.set, index: req.index, value: req.value});
            hold(stuck[$]);
          end
          RAM_FREE:
          foreach (stuck[i])
          if (stuck[i].way == req.way && stuck[i].set == req.set) begin
            stuck.delete(i);
            break;
          end
          RAM_POKE: write_word(word, req.word[38:0]);
          default: ;
        endcase
        ram_peeked[ram_data_key(h, req.way, req.set)] = 45'(read_word(word));
        ram_served++;
      end
    end
  end

  // TAG COPIES
  for (genvar c = 0; c < 3; c++) begin : g_copy
    for (genvar w = 0; w < 8; w++) begin : g_way
      stuck_t stuck[$];
      int written_set = -1;

      // MACRO ACCESS
      // The third copy is an instance outside the load copies' generate loop,
      // so its macros have paths of their own. Both branches carry one label,
      // and the code below names the same block for every copy. Its functions
      // are called by their path from the module, because Verilator 5.052
      // crashes while verilating a call by the relative name g_macros.read_word.
      if (c < 2) begin : g_macros
        wire written = `LVL_RAM_TAG_LOW(c, w).ce_in && `LVL_RAM_TAG_LOW(c, w).we_in;
        wire [5:0] written_row = `LVL_RAM_TAG_LOW(c, w).addr_in;

        function automatic bit [44:0] read_word(int set);
          bit [63:0] low = 64'(`LVL_RAM_TAG_LOW(c, w).mem[set]);
          bit [63:0] high = 64'(`LVL_RAM_TAG_HIGH(c, w).mem[set]);
          bit [63:0] value = (low & ((64'd1 << `LVL_RAM_TAG_LOW_W) - 1)) | (high << `LVL_RAM_TAG_LOW_W);
          return value[44:0];
        endfunction

        function automatic void write_word(int set, bit [44:0] value);
          bit [63:0] wide = 64'(value);
          `LVL_RAM_TAG_LOW(c, w).mem[set] = wide[`LVL_RAM_TAG_LOW_W-1:0];
          `LVL_RAM_TAG_HIGH(c, w).mem[set] = wide >> `LVL_RAM_TAG_LOW_W;
        endfunction
      end else begin : g_macros
        wire written = `LVL_RAM_TAG3_LOW(w).ce_in && `LVL_RAM_TAG3_LOW(w).we_in;
        wire [5:0] written_row = `LVL_RAM_TAG3_LOW(w).addr_in;

        function automatic bit [44:0] read_word(int set);
          bit [63:0] low = 64'(`LVL_RAM_TAG3_LOW(w).mem[set]);
          bit [63:0] high = 64'(`LVL_RAM_TAG3_HIGH(w).mem[set]);
          bit [63:0] value = (low & ((64'd1 << `LVL_RAM_TAG_LOW_W) - 1)) | (high << `LVL_RAM_TAG_LOW_W);
          return value[44:0];
        endfunction

        function automatic void write_word(int set, bit [44:0] value);
          bit [63:0] wide = 64'(value);
          `LVL_RAM_TAG3_LOW(w).mem[set] = wide[`LVL_RAM_TAG_LOW_W-1:0];
          `LVL_RAM_TAG3_HIGH(w).mem[set] = wide >> `LVL_RAM_TAG_LOW_W;
        endfunction
      end

      function automatic void hold(stuck_t entry);
        bit [44:0] value = g_copy[c].g_way[w].g_macros.read_word(entry.set);
        value[entry.index] = entry.value;
        g_copy[c].g_way[w].g_macros.write_word(entry.set, value);
      endfunction

      // both macros of a way are written together
      always @(posedge clk) begin
        written_set = -1;
        if (g_macros.written) begin
          written_set = int'(g_macros.written_row);
          if (ram_watch.exists(ram_tag_key(c, w, written_set))) begin
            ram_writes[ram_tag_key(c, w, written_set)]++;
            ram_write_at[ram_tag_key(c, w, written_set)].push_back(cycle);
          end
        end
      end

      always @(negedge clk) begin
        if (written_set >= 0) foreach (stuck[i]) if (stuck[i].set == written_set) hold(stuck[i]);

        while (ram_tag_reqs[c][w].size() > 0) begin
          automatic ram_req_t req = ram_tag_reqs[c][w].pop_front();
          automatic bit [44:0] value = g_copy[c].g_way[w].g_macros.read_word(req.set);
          case (req.op)
            RAM_FLIP: begin
              value[req.index] = ~value[req.index];
              g_copy[c].g_way[w].g_macros.write_word(req.set, value);
            end
            RAM_STUCK: begin
              stuck.push_back('{way: w, set: req.set, index: req.index, value: req.value});
              hold(stuck[$]);
            end
            RAM_FREE:
            foreach (stuck[i])
            if (stuck[i].set == req.set) begin
              stuck.delete(i);
              break;
            end
            RAM_POKE: g_copy[c].g_way[w].g_macros.write_word(req.set, req.word);
            default: ;
          endcase
          ram_peeked[ram_tag_key(c, w, req.set)] = g_copy[c].g_way[w].g_macros.read_word(req.set);
          ram_served++;
        end
      end
    end
  end

endmodule
