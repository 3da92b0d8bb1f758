typedef enum int {
  LitmusLoad     = 0,
  LitmusStore    = 1,
  LitmusFence    = 2,
  LitmusFenceTso = 3,
  LitmusAmo      = 4,
  LitmusLr       = 5,
  LitmusSc       = 6
} litmus_kind_e;

typedef struct {
  litmus_kind_e    kind;
  int              location;
  int              register_index;
  longint unsigned value;
  bit [3:0]        pred;
  bit [3:0]        succ;
  amo_func_e       func;
  bit              aq;
  bit              rl;
  int              data_register;  // SC data from this register plus value, -1 for a plain value
} tb_litmus_op_t;

typedef longint unsigned location_list_t[$];

// One term of a condition: a register of a thread, or a final memory value.
typedef struct {
  bit              final_value;
  int              thread;
  int              register_index;
  int              location;
  longint unsigned value;
} tb_litmus_term_t;

class tb_litmus_condition;
  string text;
  int counter = -1;  // location that must end as its initial value plus the successful SCs to it
  tb_litmus_term_t terms[$];
  int hits;
  int first_iteration = -1;
  string first_outcome;
endclass

class tb_litmus_thread;
  tb_litmus_op_t ops[$];
  string registers[$];
endclass

// A litmus test read from its text file, and the outcomes of its iterations.
class tb_litmus;
  string name;
  string path;
  string locations[$];
  longint unsigned init[$];
  int final_locations[$];
  int harts[$];
  tb_litmus_thread threads[$];
  tb_litmus_condition forbidden[$];
  tb_litmus_condition relaxed[$];
  bit forbid_none;
  int histogram[string];
  bit forbidden_seen[string];
  int iterations;

  // outcome of the running iteration
  longint unsigned registers[$][$];
  longint unsigned finals[$];

  // PARSING
  static function void split(string text, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int index = 0; index < text.len(); index++) begin
      byte character;
      character = text.getc(index);
      if (character == "#") break;
      if (character inside {" ", "\t", "\n", "\r"}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, " "};
        word.putc(word.len() - 1, character);
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  static function bit is_number(string text);
    if (text.len() == 0) return 0;
    for (int index = 0; index < text.len(); index++) begin
      if (!(text.getc(index) inside {["0" : "9"]})) return 0;
    end
    return 1;
  endfunction

  function int location_index(string text);
    foreach (locations[index]) if (locations[index] == text) return index;
    return -1;
  endfunction

  function int register_of(int thread, string text, bit create);
    foreach (threads[thread].registers[index]) begin
      if (threads[thread].registers[index] == text) return index;
    end
    if (!create) return -1;
    threads[thread].registers.push_back(text);
    return threads[thread].registers.size() - 1;
  endfunction

  static function bit [3:0] fence_set(string text, output bit ok);
    bit [3:0] result;
    result = '0;
    ok = text.len() > 0;
    for (int index = 0; index < text.len(); index++) begin
      case (text.getc(index))
        "r": result[FenceR] = 1'b1;
        "w": result[FenceW] = 1'b1;
        "i": result[FenceI] = 1'b1;
        "o": result[FenceO] = 1'b1;
        default: ok = 0;
      endcase
    end
    return result;
  endfunction

  // Terms look like 1:r0=1 for a register and x=2 for a final value.
  function string parse_term(string text, output tb_litmus_term_t term);
    int equal;
    int colon;
    string left;
    string right;
    equal = -1;
    colon = -1;
    for (int index = 0; index < text.len(); index++) begin
      if (text.getc(index) == "=" && equal < 0) equal = index;
      if (text.getc(index) == ":" && colon < 0) colon = index;
    end
    term = '{default: 0};
    if (equal <= 0) return $sformatf("term '%0s' has no value", text);
    left = text.substr(0, equal - 1);
    right = text.substr(equal + 1, text.len() - 1);
    if (!is_number(right)) return $sformatf("term '%0s': value is not a decimal number", text);
    term.value = longint'(right.atoi());
    if (colon > 0 && colon < equal) begin
      string thread_text;
      thread_text = left.substr(0, colon - 1);
      if (!is_number(thread_text) || thread_text.atoi() >= threads.size()) begin
        return $sformatf("term '%0s': no thread %0s", text, thread_text);
      end
      term.thread = thread_text.atoi();
      term.register_index = register_of(term.thread, left.substr(colon + 1, left.len() - 1), 0);
      if (term.register_index < 0) return $sformatf("term '%0s': thread %0d loads no such register", text, term.thread);
      return "";
    end
    term.final_value = 1;
    term.location = location_index(left);
    if (term.location < 0) return $sformatf("term '%0s': no location %0s", text, left);
    if (!(term.location inside {final_locations})) begin
      return $sformatf("term '%0s': %0s is not listed as final", text, left);
    end
    return "";
  endfunction

  function string parse_condition(string words[$], output tb_litmus_condition condition);
    condition = new();
    for (int index = 1; index < words.size(); index++) begin
      tb_litmus_term_t term;
      string problem;
      problem = parse_term(words[index], term);
      if (problem != "") return problem;
      condition.terms.push_back(term);
      condition.text = {condition.text, index > 1 ? " " : "", words[index]};
    end
    if (condition.terms.size() == 0) return "condition without terms";
    return "";
  endfunction

  // amoadd.d.aq r0 x 1, lr.d r0 x, sc.d.rl r1 x 5 or sc.d r1 x r0+1
  function string parse_atomic(int thread, string words[$], output tb_litmus_op_t op);
    string parts[$];
    string name;
    string start;
    int from;
    op = '{kind: LitmusAmo, func: AmoAdd, data_register: -1, default: 0};
    from = 0;
    for (int index = 0; index <= words[0].len(); index++) begin
      if (index == words[0].len() || words[0].getc(index) == ".") begin
        parts.push_back(words[0].substr(from, index - 1));
        from = index + 1;
      end
    end
    if (parts.size() < 2 || parts.size() > 3 || parts[1] != "d") return $sformatf("cannot read '%0s', only .d atomics", words[0]);
    if (parts.size() == 3) begin
      if (parts[2] == "aq") op.aq = 1;
      else if (parts[2] == "rl") op.rl = 1;
      else if (parts[2] == "aqrl") begin
        op.aq = 1;
        op.rl = 1;
      end else return $sformatf("cannot read ordering '%0s'", parts[2]);
    end
    name = parts[0];
    case (name)
      "lr": op.kind = LitmusLr;
      "sc": op.kind = LitmusSc;
      "amoswap": op.func = AmoSwap;
      "amoadd": op.func = AmoAdd;
      "amoxor": op.func = AmoXor;
      "amoand": op.func = AmoAnd;
      "amoor": op.func = AmoOr;
      "amomin": op.func = AmoMin;
      "amomax": op.func = AmoMax;
      "amominu": op.func = AmoMinu;
      "amomaxu": op.func = AmoMaxu;
      default: return $sformatf("cannot read '%0s'", words[0]);
    endcase
    if (words.size() != (op.kind == LitmusLr ? 3 : 4)) return $sformatf("wrong operands for %0s", words[0]);
    op.location = location_index(words[2]);
    if (op.location < 0) return $sformatf("no location %0s", words[2]);
    if (register_of(thread, words[1], 0) >= 0) return $sformatf("register %0s loaded twice", words[1]);
    if (op.kind == LitmusLr) begin
      op.register_index = register_of(thread, words[1], 1);
      return "";
    end
    start = words[3].substr(0, 0);
    if (start == "r") begin
      int plus;
      plus = -1;
      for (int index = 0; index < words[3].len(); index++) if (words[3].getc(index) == "+") plus = index;
      if (op.kind != LitmusSc || plus < 0) return $sformatf("data %0s: only an SC takes a register plus a value", words[3]);
      op.data_register = register_of(thread, words[3].substr(0, plus - 1), 0);
      if (op.data_register < 0) return $sformatf("data %0s: no such register before", words[3]);
      if (!is_number(words[3].substr(plus + 1, words[3].len() - 1))) return $sformatf("data %0s: not a decimal number", words[3]);
      op.value = longint'(words[3].substr(plus + 1, words[3].len() - 1).atoi());
    end else begin
      if (!is_number(words[3])) return $sformatf("value %0s is not a decimal number", words[3]);
      op.value = longint'(words[3].atoi());
    end
    op.register_index = register_of(thread, words[1], 1);
    return "";
  endfunction

  function string parse_line(string words[$], ref int thread);
    string keyword;
    keyword = words[0];
    if (keyword == "name" && words.size() == 2) begin
      name = words[1];
    end else if (keyword == "locations" && words.size() >= 2) begin
      for (int index = 1; index < words.size(); index++) begin
        if (location_index(words[index]) >= 0) return $sformatf("location %0s declared twice", words[index]);
        locations.push_back(words[index]);
        init.push_back(0);
      end
    end else if (keyword == "init" && words.size() >= 2) begin
      for (int index = 1; index < words.size(); index++) begin
        tb_litmus_term_t term;
        string problem;
        int saved[$];
        saved = final_locations;
        foreach (locations[location]) final_locations.push_back(location);
        problem = parse_term(words[index], term);
        final_locations = saved;
        if (problem != "") return problem;
        if (!term.final_value) return $sformatf("init '%0s' names a register", words[index]);
        init[term.location] = term.value;
      end
    end else if (keyword == "harts" && words.size() >= 2) begin
      for (int index = 1; index < words.size(); index++) begin
        if (!is_number(words[index]) || words[index].atoi() >= 2 * NumThreads) begin
          return $sformatf("hart %0s out of range", words[index]);
        end
        if (words[index].atoi() inside {harts}) return $sformatf("hart %0s used twice", words[index]);
        harts.push_back(words[index].atoi());
      end
    end else if (keyword == "thread" && words.size() == 2) begin
      if (!is_number(words[1]) || words[1].atoi() != threads.size()) begin
        return $sformatf("thread %0s out of order", words[1]);
      end
      begin
        tb_litmus_thread added;
        added = new();
        threads.push_back(added);
      end
      thread = threads.size() - 1;
    end else if (keyword.substr(0, 2) == "amo" || keyword.substr(0, 2) == "lr." || keyword.substr(0, 2) == "sc.") begin
      tb_litmus_op_t op;
      string problem;
      if (thread < 0) return $sformatf("%0s before any thread", keyword);
      problem = parse_atomic(thread, words, op);
      if (problem != "") return problem;
      threads[thread].ops.push_back(op);
    end else if (keyword == "counter" && words.size() == 2) begin
      tb_litmus_condition condition;
      condition = new();
      condition.counter = location_index(words[1]);
      if (condition.counter < 0) return $sformatf("no location %0s", words[1]);
      if (!(condition.counter inside {final_locations})) return $sformatf("counter %0s is not listed as final", words[1]);
      condition.text = {"counter ", words[1]};
      forbidden.push_back(condition);
    end else if (keyword inside {"ld", "sd", "fence", "fence.tso"}) begin
      tb_litmus_op_t op;
      if (thread < 0) return $sformatf("%0s before any thread", keyword);
      op = '{kind: LitmusLoad, func: AmoAdd, data_register: -1, default: 0};
      if (keyword == "ld" && words.size() == 3) begin
        op.kind = LitmusLoad;
        op.location = location_index(words[2]);
        if (op.location < 0) return $sformatf("no location %0s", words[2]);
        if (register_of(thread, words[1], 0) >= 0) return $sformatf("register %0s loaded twice", words[1]);
        op.register_index = register_of(thread, words[1], 1);
      end else if (keyword == "sd" && words.size() == 3) begin
        op.kind = LitmusStore;
        op.location = location_index(words[1]);
        if (op.location < 0) return $sformatf("no location %0s", words[1]);
        if (!is_number(words[2])) return $sformatf("store value %0s is not a decimal number", words[2]);
        op.value = longint'(words[2].atoi());
      end else if (keyword == "fence" && words.size() == 3) begin
        bit pred_ok;
        bit succ_ok;
        op.kind = LitmusFence;
        op.pred = fence_set(words[1], pred_ok);
        op.succ = fence_set(words[2], succ_ok);
        if (!pred_ok || !succ_ok) return "fence sets are made of r, w, i and o";
      end else if (keyword == "fence.tso" && words.size() == 1) begin
        op.kind = LitmusFenceTso;
        op.pred = 4'b0011;
        op.succ = 4'b0011;
      end else begin
        return $sformatf("wrong operands for %0s", keyword);
      end
      threads[thread].ops.push_back(op);
    end else if (keyword == "final" && words.size() >= 2) begin
      for (int index = 1; index < words.size(); index++) begin
        int location;
        location = location_index(words[index]);
        if (location < 0) return $sformatf("no location %0s", words[index]);
        final_locations.push_back(location);
      end
    end else if (keyword == "forbid" && words.size() == 2 && words[1] == "none") begin
      forbid_none = 1;
    end else if (keyword == "forbid" || keyword == "relaxed") begin
      tb_litmus_condition condition;
      string problem;
      problem = parse_condition(words, condition);
      if (problem != "") return problem;
      if (keyword == "forbid") forbidden.push_back(condition);
      else relaxed.push_back(condition);
    end else begin
      return $sformatf("cannot read '%0s'", keyword);
    end
    return "";
  endfunction

  // Returns an empty string or the first problem with its line number.
  function string load(string file_path);
    int handle;
    int number;
    int thread;
    string text;
    string words[$];
    path = file_path;
    handle = $fopen(file_path, "r");
    if (handle == 0) return $sformatf("cannot open litmus file %0s", file_path);
    number = 0;
    thread = -1;
    while ($fgets(text, handle) > 0) begin
      string problem;
      number++;
      split(text, words);
      if (words.size() == 0) continue;
      problem = parse_line(words, thread);
      if (problem != "") begin
        $fclose(handle);
        return $sformatf("%0s:%0d: %0s", file_path, number, problem);
      end
    end
    $fclose(handle);
    if (name == "") return $sformatf("%0s: no name", file_path);
    if (threads.size() == 0) return $sformatf("%0s: no thread", file_path);
    if (harts.size() != threads.size()) begin
      return $sformatf("%0s: %0d threads and %0d harts", file_path, threads.size(), harts.size());
    end
    if (forbid_none == (forbidden.size() > 0)) begin
      return $sformatf("%0s: needs either forbid lines or 'forbid none'", file_path);
    end
    return "";
  endfunction

  // OUTCOMES
  function void start_iteration();
    registers.delete();
    foreach (threads[thread]) begin
      longint unsigned values[$];
      foreach (threads[thread].registers[index]) values.push_back(0);
      registers.push_back(values);
    end
    finals.delete();
    foreach (locations[index]) finals.push_back(0);
  endfunction

  function bit holds(tb_litmus_condition condition);
    if (condition.counter >= 0) return finals[condition.counter] != init[condition.counter] + successes(condition.counter);
    foreach (condition.terms[index]) begin
      tb_litmus_term_t term;
      term = condition.terms[index];
      if (term.final_value && finals[term.location] != term.value) return 0;
      if (!term.final_value && registers[term.thread][term.register_index] != term.value) return 0;
    end
    return 1;
  endfunction

  function string outcome();
    string text;
    text = "";
    foreach (threads[thread]) begin
      foreach (threads[thread].registers[index]) begin
        text = {text, text.len() > 0 ? " " : "", $sformatf("%0d:%0s=%0d", thread,
                                                           threads[thread].registers[index],
                                                           registers[thread][index])};
      end
    end
    foreach (final_locations[index]) begin
      text = {text, text.len() > 0 ? " " : "", $sformatf("%0s=%0d", locations[final_locations[index]],
                                                         finals[final_locations[index]])};
    end
    return text;
  endfunction

  function int successes(int location);
    int count;
    count = 0;
    foreach (threads[thread]) begin
      foreach (threads[thread].ops[index]) begin
        tb_litmus_op_t op;
        op = threads[thread].ops[index];
        if (op.kind == LitmusSc && op.location == location && registers[thread][op.register_index] == 0) count++;
      end
    end
    return count;
  endfunction

  // A value no store of the test wrote, and not the initial one, can never be
  // legal. An AMO other than a swap or an SC of a register value can write
  // values the file does not list, so its location is not checked.
  function bit possible(int location, longint unsigned value);
    if (value == init[location]) return 1;
    foreach (threads[thread]) begin
      foreach (threads[thread].ops[index]) begin
        tb_litmus_op_t op;
        op = threads[thread].ops[index];
        if (op.location != location) continue;
        if (op.kind inside {LitmusStore, LitmusSc} && op.data_register < 0 && op.value == value) return 1;
        if (op.kind == LitmusAmo && op.func == AmoSwap && op.value == value) return 1;
        if (op.kind == LitmusAmo && op.func != AmoSwap || op.kind == LitmusSc && op.data_register >= 0) return 1;
      end
    end
    return 0;
  endfunction

  function string impossible_value();
    foreach (threads[thread]) begin
      foreach (threads[thread].ops[index]) begin
        tb_litmus_op_t op;
        op = threads[thread].ops[index];
        if (op.kind == LitmusSc && registers[thread][op.register_index] > 1) begin
          return $sformatf("%0d:%0s=%h is not an SC result", thread, threads[thread].registers[op.register_index],
                           registers[thread][op.register_index]);
        end
        if (!(op.kind inside {LitmusLoad, LitmusAmo, LitmusLr})) continue;
        if (!possible(op.location, registers[thread][op.register_index])) begin
          return $sformatf("%0d:%0s=%h was never stored to %0s", thread,
                           threads[thread].registers[op.register_index],
                           registers[thread][op.register_index], locations[op.location]);
        end
      end
    end
    foreach (locations[location]) begin
      if (!possible(location, finals[location])) begin
        return $sformatf("final %0s=%h was never stored", locations[location], finals[location]);
      end
    end
    return "";
  endfunction

  function void record(int iteration);
    string text;
    text = outcome();
    if (histogram.exists(text)) histogram[text]++;
    else histogram[text] = 1;
    foreach (forbidden[index]) begin
      if (!holds(forbidden[index])) continue;
      forbidden[index].hits++;
      forbidden_seen[text] = 1;
      if (forbidden[index].first_iteration < 0) begin
        forbidden[index].first_iteration = iteration;
        forbidden[index].first_outcome = text;
      end
    end
    foreach (relaxed[index]) if (holds(relaxed[index])) relaxed[index].hits++;
    iterations++;
  endfunction

  // Every outcome built from the values each register can hold (the initial
  // value or one a store of the test writes there) and each final location can
  // hold (a value stored there, since every store is performed) that no forbid
  // line names. An empty list means there were too many to list.
  function void allowed_outcomes(ref string allowed[$]);
    location_list_t choices[$];
    int pick[$];
    int total;
    allowed.delete();
    start_iteration();
    total = 1;
    foreach (threads[thread]) begin
      foreach (threads[thread].ops[index]) begin
        if (threads[thread].ops[index].kind == LitmusLoad) begin
          choices.push_back(location_values(threads[thread].ops[index].location, 0));
        end
      end
    end
    foreach (final_locations[index]) choices.push_back(location_values(final_locations[index], 1));
    foreach (choices[slot]) begin
      total *= choices[slot].size();
      pick.push_back(0);
    end
    if (total > 1024) return;

    for (int combination = 0; combination < total; combination++) begin
      int slot;
      bit forbidden_one;
      slot = 0;
      foreach (threads[thread]) begin
        foreach (threads[thread].ops[index]) begin
          if (threads[thread].ops[index].kind != LitmusLoad) continue;
          registers[thread][threads[thread].ops[index].register_index] = choices[slot][pick[slot]];
          slot++;
        end
      end
      foreach (final_locations[index]) begin
        finals[final_locations[index]] = choices[slot][pick[slot]];
        slot++;
      end
      forbidden_one = 0;
      foreach (forbidden[index]) if (holds(forbidden[index])) forbidden_one = 1;
      if (!forbidden_one) allowed.push_back(outcome());

      // next combination, last slot fastest
      for (int position = pick.size() - 1; position >= 0; position--) begin
        pick[position]++;
        if (pick[position] < choices[position].size()) break;
        pick[position] = 0;
      end
    end
  endfunction

  function location_list_t location_values(int location, bit stored_only);
    location_list_t values;
    foreach (threads[thread]) begin
      foreach (threads[thread].ops[index]) begin
        tb_litmus_op_t op;
        op = threads[thread].ops[index];
        if (op.kind == LitmusStore && op.location == location && !(op.value inside {values})) values.push_back(op.value);
      end
    end
    if (!stored_only || values.size() == 0) begin
      if (!(init[location] inside {values})) values.push_front(init[location]);
    end
    return values;
  endfunction

  function void report();
    string text;
    string allowed[$];
    string missing;
    int seen;
    allowed_outcomes(allowed);
    seen = 0;
    missing = "";
    foreach (allowed[index]) begin
      if (histogram.exists(allowed[index])) seen++;
      else missing = {missing, missing.len() > 0 ? ", " : "", allowed[index]};
    end
    if (allowed.size() > 0) begin
      $display("LITMUS %0s iterations %0d outcomes %0d, allowed outcomes seen %0d of %0d", name, iterations,
               histogram.num(), seen, allowed.size());
      if (missing.len() > 0) $display("LITMUS %0s allowed, not seen: %0s", name, missing);
    end else begin
      $display("LITMUS %0s iterations %0d outcomes %0d, allowed outcomes too many to list", name, iterations,
               histogram.num());
    end
    foreach (histogram[key]) begin
      $display("  %6d  %0s%0s", histogram[key], key, forbidden_seen.exists(key) ? "  FORBIDDEN" : "");
    end
    foreach (forbidden[index]) begin
      $display("  forbidden %0s: %0d", forbidden[index].text, forbidden[index].hits);
    end
    foreach (relaxed[index]) begin
      $display("  relaxed %0s: %0d", relaxed[index].text, relaxed[index].hits);
    end
  endfunction
endclass
