// Litmus programs and the outcomes that TSO allows for them.
package lvl_litmus_pkg;

  localparam int MAX_THREADS = 4;
  localparam int MAX_BUFFER = 8;

  typedef enum int {
    LITMUS_STORE,
    LITMUS_LOAD,
    LITMUS_FENCE
  } litmus_kind_e;

  class litmus_op;
    litmus_kind_e kind;
    int thread;
    int location;
    int register_index;  // loads only
    longint unsigned value;  // stores only
  endclass

  // One state of the reference machine: program counters, registers, one
  // FIFO store buffer per thread and flat memory
  class litmus_state;
    int pc[MAX_THREADS];
    int buffer_count[MAX_THREADS];
    int buffer_location[MAX_THREADS][MAX_BUFFER];
    longint unsigned buffer_value[MAX_THREADS][MAX_BUFFER];
    longint unsigned registers[$];
    longint unsigned memory[$];

    function litmus_state copy();
      litmus_state other = new();
      other.pc = pc;
      other.buffer_count = buffer_count;
      other.buffer_location = buffer_location;
      other.buffer_value = buffer_value;
      other.registers = registers;
      other.memory = memory;
      return other;
    endfunction

    function string key();
      string text = "";
      foreach (pc[t]) begin
        text = {text, $sformatf("%0d:", pc[t])};
        for (int k = 0; k < buffer_count[t]; k++)
        text = {text, $sformatf("%0d=%0h,", buffer_location[t][k], buffer_value[t][k])};
        text = {text, "|"};
      end
      foreach (registers[r]) text = {text, $sformatf("%0h,", registers[r])};
      foreach (memory[m]) text = {text, $sformatf("%0h,", memory[m])};
      return text;
    endfunction
  endclass

  class litmus_test;
    string name;
    string location_names[$];
    longint unsigned location_addresses[$];
    string register_names[$];
    int final_locations[$];
    litmus_op ops[$];
    int thread_first[MAX_THREADS];
    int thread_length[MAX_THREADS];
    int threads;
    int expected_count;
    string forbidden[$];
    string relaxed[$];
    bit allowed[string];
    string error;

    function new();
      foreach (thread_first[t]) begin
        thread_first[t]  = 0;
        thread_length[t] = 0;
      end
      threads = 0;
      expected_count = -1;
      error = "";
    endfunction

    // PARSING

    static function void split(string line, ref string words[$]);
      string word = "";
      words.delete();
      for (int i = 0; i < line.len(); i++) begin
        byte c = line[i];
        if (c == 8'd35) break;  // '#'
        if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(c)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    function int location_index(string location);
      foreach (location_names[i]) if (location_names[i] == location) return i;
      return -1;
    endfunction

    function int register_index(string register_name);
      foreach (register_names[i]) if (register_names[i] == register_name) return i;
      return -1;
    endfunction

    // Rewrites "name=value ..." in the canonical order of outcome()
    function string canonical(string words[$], int first);
      longint unsigned register_values[$];
      longint unsigned final_values[$];
      int register_seen = 0;
      int final_seen = 0;
      foreach (register_names[i]) register_values.push_back(0);
      foreach (final_locations[i]) final_values.push_back(0);
      for (int i = first; i < words.size(); i++) begin
        string field = words[i];
        int split_at = -1;
        string left;
        longint unsigned value;
        int index;
        for (int k = 0; k < field.len(); k++) if (field[k] == 8'd61) split_at = k;  // '='
        if (split_at < 1) begin
          error = {"bad outcome field ", field};
          return "";
        end
        left = field.substr(0, split_at - 1);
        void'($sscanf(field.substr(split_at + 1, field.len() - 1), "%h", value));
        index = register_index(left);
        if (index >= 0) begin
          register_values[index] = value;
          register_seen++;
          continue;
        end
        index = location_index(left);
        for (int k = 0; k < final_locations.size(); k++)
        if (final_locations[k] == index) begin
          final_values[k] = value;
          final_seen++;
          index = -2;
        end
        if (index != -2) begin
          error = {"outcome names an unknown register or final location: ", left};
          return "";
        end
      end
      if (register_seen != register_names.size() || final_seen != final_locations.size()) begin
        error = "an outcome must name every register and final location once";
        return "";
      end
      return outcome(register_values, final_values);
    endfunction

    function string outcome(longint unsigned register_values[$], longint unsigned final_values[$]);
      string text = "";
      foreach (register_names[i])
      text = {text, (text.len() > 0) ? " " : "", $sformatf("%s=%0h", register_names[i], register_values[i])};
      foreach (final_locations[i])
      text = {
        text,
        (text.len() > 0) ? " " : "",
        $sformatf("%s=%0h", location_names[final_locations[i]], final_values[i])
      };
      return text;
    endfunction

    // A test file holds, one per line (# starts a comment):
    //   name NAME
    //   loc NAME ADDRESS             an 8-byte location, address in hex
    //   thread N                     the operations below belong to thread N
    //   st LOC VALUE | ld REG LOC | fence
    //   final LOC...                 locations read once every store is visible
    //   outcomes N                   number of outcomes that TSO allows
    //   forbid OUTCOME | relaxed OUTCOME   with OUTCOME as REG=VALUE ... LOC=VALUE
    // Returns 0 on success, else sets error.
    function int parse(string path);
      int handle;
      string line;
      string words[$];
      string pending_outcomes[$];
      bit pending_forbid[$];
      int current = -1;
      int line_number = 0;

      handle = $fopen(path, "r");
      if (handle == 0) begin
        error = {"cannot open ", path};
        return 1;
      end

      while ($fgets(
          line, handle
      ) > 0) begin
        line_number++;
        split(line, words);
        if (words.size() == 0) continue;
        case (words[0])
          "name": name = words[1];
          "loc": begin
            longint unsigned address;
            void'($sscanf(words[2], "%h", address));
            location_names.push_back(words[1]);
            location_addresses.push_back(address);
          end
          "thread": begin
            current = words[1].atoi();
            if (current < 0 || current >= MAX_THREADS || thread_length[current] != 0) begin
              error = $sformatf("%s:%0d: bad or repeated thread", path, line_number);
              break;
            end
            thread_first[current] = ops.size();
            if (current + 1 > threads) threads = current + 1;
          end
          "st", "ld", "fence": begin
            litmus_op op = new();
            op.thread = current;
            op.location = -1;
            op.register_index = -1;
            op.value = 0;
            if (current < 0) begin
              error = $sformatf("%s:%0d: operation outside a thread", path, line_number);
              break;
            end
            if (words[0] == "st") begin
              op.kind = LITMUS_STORE;
              op.location = location_index(words[1]);
              void'($sscanf(words[2], "%h", op.value));
            end else if (words[0] == "ld") begin
              op.kind = LITMUS_LOAD;
              op.location = location_index(words[2]);
              if (register_index(words[1]) >= 0) begin
                error = $sformatf("%s:%0d: register written twice", path, line_number);
                break;
              end
              register_names.push_back(words[1]);
              op.register_index = register_names.size() - 1;
            end else begin
              op.kind = LITMUS_FENCE;
            end
            if (op.kind != LITMUS_FENCE && op.location < 0) begin
              error = $sformatf("%s:%0d: unknown location", path, line_number);
              break;
            end
            ops.push_back(op);
            thread_length[current]++;
          end
          "final": for (int i = 1; i < words.size(); i++) final_locations.push_back(location_index(words[i]));
          "outcomes": expected_count = words[1].atoi();
          "forbid", "relaxed": begin
            pending_outcomes.push_back(line);
            pending_forbid.push_back(words[0] == "forbid");
          end
          default: begin
            error = $sformatf("%s:%0d: unknown keyword %s", path, line_number, words[0]);
            break;
          end
        endcase
      end
      $fclose(handle);
      if (error.len() > 0) return 1;

      foreach (pending_outcomes[i]) begin
        string text;
        split(pending_outcomes[i], words);
        text = canonical(words, 1);
        if (text.len() == 0) return 1;
        if (pending_forbid[i]) forbidden.push_back(text);
        else relaxed.push_back(text);
      end
      if (threads == 0 || location_names.size() == 0) begin
        error = {path, ": no thread or no location"};
        return 1;
      end
      return 0;
    endfunction

    // ENUMERATION

    // Every interleaving of program steps and buffer drains, explored once
    // per distinct state. A finished state has run every program to its end
    // and drained every buffer.
    function void enumerate();
      litmus_state work[$];
      bit seen[string];
      litmus_state start = new();

      allowed.delete();
      foreach (start.pc[t]) begin
        start.pc[t] = 0;
        start.buffer_count[t] = 0;
      end
      foreach (register_names[i]) start.registers.push_back(0);
      foreach (location_names[i]) start.memory.push_back(0);
      work.push_back(start);
      seen[start.key()] = 1;

      while (work.size() > 0) begin
        litmus_state state = work.pop_back();
        bit finished = 1;

        for (int t = 0; t < threads; t++) begin
          litmus_state next;

          // Drain the oldest buffered store
          if (state.buffer_count[t] > 0) begin
            finished = 0;
            next = state.copy();
            next.memory[next.buffer_location[t][0]] = next.buffer_value[t][0];
            for (int k = 1; k < next.buffer_count[t]; k++) begin
              next.buffer_location[t][k-1] = next.buffer_location[t][k];
              next.buffer_value[t][k-1] = next.buffer_value[t][k];
            end
            next.buffer_count[t]--;
            push_new(next, work, seen);
          end

          // Execute the next program step
          if (state.pc[t] < thread_length[t]) begin
            litmus_op op = ops[thread_first[t]+state.pc[t]];
            finished = 0;
            if (op.kind == LITMUS_FENCE && state.buffer_count[t] != 0) continue;
            next = state.copy();
            next.pc[t]++;
            if (op.kind == LITMUS_STORE) begin
              if (next.buffer_count[t] == MAX_BUFFER) begin
                error = "store buffer bound exceeded";
                return;
              end
              next.buffer_location[t][next.buffer_count[t]] = op.location;
              next.buffer_value[t][next.buffer_count[t]] = op.value;
              next.buffer_count[t]++;
            end else if (op.kind == LITMUS_LOAD) begin
              next.registers[op.register_index] = next.memory[op.location];
              for (int k = 0; k < next.buffer_count[t]; k++)
              if (next.buffer_location[t][k] == op.location)
                next.registers[op.register_index] = next.buffer_value[t][k];
            end
            push_new(next, work, seen);
          end
        end

        if (finished) begin
          longint unsigned final_values[$];
          foreach (final_locations[i]) final_values.push_back(state.memory[final_locations[i]]);
          allowed[outcome(state.registers, final_values)] = 1;
        end
      end
    endfunction

    static function void push_new(litmus_state state, ref litmus_state work[$], ref bit seen[string]);
      string text = state.key();
      if (!seen.exists(text)) begin
        seen[text] = 1;
        work.push_back(state);
      end
    endfunction

    // Compares the enumeration with the outcome count and the forbidden and
    // relaxed outcomes written in the test by hand. Returns 0 when they agree.
    function int check_enumeration();
      if (expected_count >= 0 && allowed.size() != expected_count) begin
        error =
            $sformatf("%s: %0d outcomes allowed, the test states %0d", name, allowed.size(), expected_count);
        return 1;
      end
      foreach (forbidden[i])
      if (allowed.exists(forbidden[i])) begin
        error = {name, ": forbidden outcome is allowed: ", forbidden[i]};
        return 1;
      end
      foreach (relaxed[i])
      if (!allowed.exists(relaxed[i])) begin
        error = {name, ": relaxed outcome is not allowed: ", relaxed[i]};
        return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
