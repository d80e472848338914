// Linear-search reference model and case files

package kac_ref_pkg;

  import kac_pkg::*;

  localparam int unsigned MaxVersions = 16;
  localparam int unsigned ReadsUnknown = 'hFFFF;

  typedef struct packed {
    logic [11:0]  id;
    logic [2:0]   table_id;
    logic         ipv6;
    logic [127:0] src;
    logic [7:0]   src_len;
    logic [127:0] dst;
    logic [7:0]   dst_len;
    logic [15:0]  sport_lo;
    logic [15:0]  sport_hi;
    logic [15:0]  dport_lo;
    logic [15:0]  dport_hi;
    logic [7:0]   proto;
    logic         proto_any;
    logic [15:0]  action;
  } ref_rule_t;

  typedef struct packed {
    logic        hit;
    logic [11:0] rule;
    logic [15:0] action;
  } ref_result_t;

  typedef struct packed {
    logic        used;
    logic        ipv6;
    logic [15:0] default_action;
    logic [12:0] bound;
  } ref_table_t;

  typedef struct packed {
    logic [2:0]   table_id;
    logic [295:0] key;
    logic [15:0]  reads;
  } ref_key_t;

  typedef enum int {
    StepWrite,
    StepWriteErr,
    StepRead,
    StepReadErr,
    StepDrain,
    StepPublish
  } step_kind_e;

  typedef struct packed {
    step_kind_e  kind;
    logic [11:0] addr;
    logic [31:0] data;
    int          version;
  } ref_step_t;

  // Case contents
  ref_table_t tables[NumTables];
  ref_rule_t rules[$];
  int version_first[$];
  int version_count[$];
  ref_key_t keys[$];
  ref_step_t steps[$];
  bit filter_set[bit [138:0]];
  ref_result_t expected[$];
  logic [1:0] fault_error[int];
  ref_result_t fault_result[int];
  int num_versions;

  // Split a line into whether it carries data
  function automatic bit data_line(string line);
    for (int idx = 0; idx < line.len(); idx++) begin
      if (line[idx] == "#") return 0;
      if (line[idx] != " " && line[idx] != "\t" && line[idx] != "\n" && line[idx] != "\r") return 1;
    end
    return 0;
  endfunction

  function automatic bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  // Load tables.txt
  function automatic void load_tables(string path);
    int fd;
    string line;
    logic [31:0] table_id, key_type, default_action, bound;
    foreach (tables[t]) tables[t] = '0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h %h %h", table_id, key_type, default_action, bound) != 4)
        $fatal(1, "FAIL case: bad line in %s: %s", path, line);
      tables[table_id[2:0]].used = 1'b1;
      tables[table_id[2:0]].ipv6 = key_type[0];
      tables[table_id[2:0]].default_action = default_action[15:0];
      tables[table_id[2:0]].bound = bound[12:0];
    end
    $fclose(fd);
  endfunction

  // Append one rules file as the next version
  function automatic void load_rules(string path);
    int fd;
    string line;
    ref_rule_t rule;
    logic [31:0] id, table_id, key_type, src_len, dst_len, sport_lo, sport_hi;
    logic [31:0] dport_lo, dport_hi, proto, proto_any, action;
    logic [127:0] src, dst;
    version_first.push_back(rules.size());
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              id,
              table_id,
              key_type,
              src,
              src_len,
              dst,
              dst_len,
              sport_lo,
              sport_hi,
              dport_lo,
              dport_hi,
              proto,
              proto_any,
              action
          ) != 14)
        $fatal(1, "FAIL case: bad line in %s: %s", path, line);
      rule.id = id[11:0];
      rule.table_id = table_id[2:0];
      rule.ipv6 = key_type[0];
      rule.src = src;
      rule.src_len = src_len[7:0];
      rule.dst = dst;
      rule.dst_len = dst_len[7:0];
      rule.sport_lo = sport_lo[15:0];
      rule.sport_hi = sport_hi[15:0];
      rule.dport_lo = dport_lo[15:0];
      rule.dport_hi = dport_hi[15:0];
      rule.proto = proto[7:0];
      rule.proto_any = proto_any[0];
      rule.action = action[15:0];
      rules.push_back(rule);
    end
    $fclose(fd);
    version_count.push_back(rules.size() - version_first[version_first.size()-1]);
  endfunction

  // Load keys.txt
  function automatic void load_keys(string path);
    int fd;
    string line;
    ref_key_t entry;
    logic [31:0] table_id, reads;
    logic [295:0] key;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h %h", table_id, key, reads) != 3)
        $fatal(1, "FAIL case: bad line in %s: %s", path, line);
      entry.table_id = table_id[2:0];
      entry.key = key;
      entry.reads = reads[15:0];
      keys.push_back(entry);
    end
    $fclose(fd);
  endfunction

  // Load filter.txt into the set of entered prefixes
  function automatic void load_filter(string path);
    int fd;
    string line;
    logic [31:0] table_id, key_type, len;
    logic [127:0] prefix;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h %h %h", table_id, key_type, len, prefix) != 4)
        $fatal(1, "FAIL case: bad line in %s: %s", path, line);
      filter_set[filter_key(table_id[2:0], key_type[0], prefix, len)] = 1'b1;
    end
    $fclose(fd);
  endfunction

  // Load prog.txt
  function automatic void load_program(string path);
    int fd;
    int publishes;
    string line, op;
    ref_step_t step;
    logic [31:0] addr, data;
    publishes = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      addr = '0;
      data = '0;
      op   = "";
      void'($sscanf(line, "%s %h %h", op, addr, data));
      step = '0;
      step.addr = addr[11:0];
      step.data = data;
      case (op)
        "W": step.kind = StepWrite;
        "X": step.kind = StepWriteErr;
        "R": step.kind = StepRead;
        "RX": step.kind = StepReadErr;
        "DRAIN": step.kind = StepDrain;
        "PUBLISH": begin
          // Number versions by their order, because the count is written in decimal by some
          // generators and in hexadecimal by others
          step.kind = StepPublish;
          publishes++;
          step.version = publishes;
        end
        default: $fatal(1, "FAIL case: bad step in %s: %s", path, line);
      endcase
      steps.push_back(step);
    end
    $fclose(fd);
  endfunction

  // Load expect.txt, the outcome of keys that reach a faulty word
  function automatic void load_faults(string path);
    int fd;
    string line;
    logic [31:0] index, hit, rule, action, error;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL case: cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (!data_line(line)) continue;
      if ($sscanf(line, "%h %h %h %h %h", index, hit, rule, action, error) != 5)
        $fatal(1, "FAIL case: bad line in %s: %s", path, line);
      fault_result[int'(index)] = '{hit: hit[0], rule: rule[11:0], action: action[15:0]};
      fault_error[int'(index)]  = error[1:0];
    end
    $fclose(fd);
  endfunction

  // Key of the filter set: table, length and source masked to the length
  function automatic bit [138:0] filter_key(logic [2:0] table_id, logic ipv6, logic [127:0] src,
                                            logic [31:0] len);
    return {table_id, len[7:0], kac_crc_pkg::mask_addr(src, int'(len), ipv6 ? 128 : 32)};
  endfunction

  function automatic bit prefix_equal(logic [127:0] left, logic [127:0] right, int len, int width);
    return kac_crc_pkg::mask_addr(left, len, width) == kac_crc_pkg::mask_addr(right, len, width);
  endfunction

  // Match of one rule against a key of table table_id
  function automatic bit rule_matches(ref_rule_t rule, logic [2:0] table_id, logic ipv6,
                                      logic [295:0] key);
    kac_key_t fields;
    int width;
    fields = kac_key_t'(key);
    width  = ipv6 ? 128 : 32;
    if (rule.table_id != table_id) return 0;
    if (fields.sport < rule.sport_lo || fields.sport > rule.sport_hi) return 0;
    if (fields.dport < rule.dport_lo || fields.dport > rule.dport_hi) return 0;
    if (!rule.proto_any && rule.proto != fields.proto) return 0;
    if (!prefix_equal(fields.src, rule.src, int'(rule.src_len), width)) return 0;
    if (!prefix_equal(fields.dst, rule.dst, int'(rule.dst_len), width)) return 0;
    return 1;
  endfunction

  // Lowest-ID matching rule of the table in one version
  function automatic ref_result_t search(int version, logic [2:0] table_id, logic [295:0] key);
    ref_result_t result;
    int first, last;
    result = '0;
    result.action = tables[table_id].default_action;
    first = version_first[version];
    last = first + version_count[version];
    for (int idx = first; idx < last; idx++) begin
      if ((!result.hit || rules[idx].id < result.rule) && rule_matches(
              rules[idx], table_id, tables[table_id].ipv6, key
          )) begin
        result.hit = 1'b1;
        result.rule = rules[idx].id;
        result.action = rules[idx].action;
      end
    end
    return result;
  endfunction

  // Read a case directory and compute every key's result in every version
  function automatic void load_case(string dir);
    load_tables({dir, "/tables.txt"});
    load_rules({dir, "/rules.txt"});
    for (int version = 1; version < MaxVersions; version++) begin
      string path;
      path = $sformatf("%s/rules.%0d.txt", dir, version);
      if (!file_exists(path)) break;
      load_rules(path);
    end
    num_versions = version_first.size();
    load_keys({dir, "/keys.txt"});
    if (file_exists({dir, "/filter.txt"})) load_filter({dir, "/filter.txt"});
    load_program({dir, "/prog.txt"});
    if (file_exists({dir, "/expect.txt"})) load_faults({dir, "/expect.txt"});
    foreach (steps[idx]) begin
      if (steps[idx].kind == StepPublish && steps[idx].version >= num_versions)
        $fatal(1, "FAIL case: publish %0d with %0d rule lists", steps[idx].version, num_versions);
    end
    expected.delete();
    foreach (keys[idx]) begin
      for (int version = 0; version < num_versions; version++) begin
        expected.push_back(search(version, keys[idx].table_id, keys[idx].key));
      end
    end
  endfunction

  function automatic ref_result_t expected_result(int index, int version);
    return expected[index*num_versions+version];
  endfunction

endpackage
