// LPM reference model and case files

package kac_lpm_ref_pkg;

  import kac_lpm_pkg::*;

  // Model versions kept for old-or-new checks, plus the working copy and one saved copy
  localparam int unsigned VersionSlots = 32;
  localparam int unsigned WorkSlot = VersionSlots;
  localparam int unsigned SavedSlot = VersionSlots + 1;
  localparam int unsigned AllSlots = VersionSlots + 2;
  localparam int unsigned PrefixLenW = 8;

  typedef struct packed {
    kac_lpm_addr_t         prefix;
    logic [PrefixLenW-1:0] len;
    kac_lpm_hop_t          hop;
  } lpm_route_t;

  typedef enum int {
    ExpectOk,
    ExpectParity,
    ExpectFormat
  } lpm_expect_e;

  typedef struct {
    kac_lpm_table_t table_id;
    kac_lpm_addr_t  addr;
    lpm_expect_e    outcome;
  } lpm_key_t;

  typedef enum int {
    OpNode,
    OpRoot,
    OpAdd,
    OpDel,
    OpSet,
    OpDefault,
    OpPublish,
    OpDrain,
    OpFree,
    OpStats,
    OpExpectSlverr,
    OpMark
  } lpm_op_e;

  typedef struct {
    lpm_op_e               kind;
    int                    line;
    int                    table_id;
    kac_lpm_addr_t         prefix;
    logic [PrefixLenW-1:0] len;
    kac_lpm_hop_t          hop;
    int                    addr;
    logic [LpmNodeW-1:0]   word;
    logic [31:0]           value;
    int                    first;
    int                    count;
    int                    depth[LpmTables];
    string                 name;
  } lpm_op_t;

  // Case contents
  lpm_key_t keys[$];
  lpm_op_t ops[$];
  int free_addrs[$];

  // Model: route lists and default next hops per slot
  lpm_route_t routes[AllSlots][LpmTables][$];
  kac_lpm_hop_t defaults[AllSlots][LpmTables];
  int newest = 0;

  //--------------------------------------------------------------------------
  // Model

  function automatic int slot_of(int version);
    return version % VersionSlots;
  endfunction

  // Version 0 is the state after reset: every table empty, default next hop zero
  function automatic void model_init();
    for (int slot = 0; slot < AllSlots; slot++) begin
      for (int t = 0; t < LpmTables; t++) begin
        routes[slot][t].delete();
        defaults[slot][t] = '0;
      end
    end
    newest = 0;
  endfunction

  function automatic kac_lpm_addr_t prefix_mask(logic [PrefixLenW-1:0] len);
    return ~({LpmAddrW{1'b1}} >> len);
  endfunction

  function automatic int find_route(int slot, int table_id, kac_lpm_addr_t prefix,
                                    logic [PrefixLenW-1:0] len);
    foreach (routes[slot][table_id][idx]) begin
      if (routes[slot][table_id][idx].len == len && routes[slot][table_id][idx].prefix == prefix)
        return idx;
    end
    return -1;
  endfunction

  // Pending changes go to the working copy. Each returns an error text or "".
  function automatic string work_add(int table_id, kac_lpm_addr_t prefix,
                                     logic [PrefixLenW-1:0] len, kac_lpm_hop_t hop);
    lpm_route_t route;
    if (len > LpmAddrW) return $sformatf("length %0d over %0d", len, LpmAddrW);
    if ((prefix & ~prefix_mask(len)) != '0) return "prefix bits set below its length";
    if (find_route(WorkSlot, table_id, prefix, len) >= 0) return "prefix added twice";
    route.prefix = prefix;
    route.len = len;
    route.hop = hop;
    routes[WorkSlot][table_id].push_back(route);
    return "";
  endfunction

  function automatic string work_del(int table_id, kac_lpm_addr_t prefix,
                                     logic [PrefixLenW-1:0] len);
    int idx;
    idx = find_route(WorkSlot, table_id, prefix, len);
    if (idx < 0) return "deleted prefix is not in the table";
    routes[WorkSlot][table_id].delete(idx);
    return "";
  endfunction

  function automatic string work_set(int table_id, kac_lpm_addr_t prefix,
                                     logic [PrefixLenW-1:0] len, kac_lpm_hop_t hop);
    int idx;
    idx = find_route(WorkSlot, table_id, prefix, len);
    if (idx < 0) return "changed prefix is not in the table";
    routes[WorkSlot][table_id][idx].hop = hop;
    return "";
  endfunction

  function automatic void copy_table(int from_slot, int to_slot, int table_id);
    routes[to_slot][table_id]   = routes[from_slot][table_id];
    defaults[to_slot][table_id] = defaults[from_slot][table_id];
  endfunction

  // New version from the newest one, with the tables of mask taken from another slot
  function automatic int publish_tables(int from_slot, logic [LpmTables-1:0] mask);
    int to_slot;
    to_slot = slot_of(newest + 1);
    for (int t = 0; t < LpmTables; t++) begin
      copy_table(mask[t] ? from_slot : slot_of(newest), to_slot, t);
    end
    newest++;
    return newest;
  endfunction

  // New version with every table empty, as after reset
  function automatic int publish_reset();
    int to_slot;
    to_slot = slot_of(newest + 1);
    for (int t = 0; t < LpmTables; t++) begin
      routes[to_slot][t].delete();
      defaults[to_slot][t] = '0;
    end
    newest++;
    return newest;
  endfunction

  function automatic void save_version(int version);
    for (int t = 0; t < LpmTables; t++) copy_table(slot_of(version), SavedSlot, t);
  endfunction

  // Longest match by linear search
  function automatic void lookup(input int version, input int table_id, input kac_lpm_addr_t addr,
                                 output logic hit, output kac_lpm_hop_t hop);
    int slot;
    int best_len;
    slot = slot_of(version);
    best_len = -1;
    hit = 1'b0;
    hop = defaults[slot][table_id];
    foreach (routes[slot][table_id][idx]) begin
      lpm_route_t route;
      route = routes[slot][table_id][idx];
      if (int'(route.len) > best_len && ((addr ^ route.prefix) & prefix_mask(
              route.len
          )) == '0) begin
        best_len = int'(route.len);
        hit = 1'b1;
        hop = route.hop;
      end
    end
  endfunction

  function automatic kac_lpm_hop_t default_hop(int version, int table_id);
    return defaults[slot_of(version)][table_id];
  endfunction

  function automatic int routes_in(int version);
    int total;
    total = 0;
    for (int t = 0; t < LpmTables; t++) total += routes[slot_of(version)][t].size();
    return total;
  endfunction

  //--------------------------------------------------------------------------
  // Case files

  function automatic bit data_line(string line);
    for (int idx = 0; idx < line.len(); idx++) begin
      if (line[idx] == "#") return 0;
      if (line[idx] != " " && line[idx] != "\t" && line[idx] != "\n" && line[idx] != "\r") return 1;
    end
    return 0;
  endfunction

  // Split a line at spaces
  function automatic void split(input string line, output string fields[$]);
    string field;
    fields.delete();
    field = "";
    for (int idx = 0; idx < line.len(); idx++) begin
      if (line[idx] == " " || line[idx] == "\t" || line[idx] == "\n" || line[idx] == "\r") begin
        if (field != "") fields.push_back(field);
        field = "";
      end else begin
        field = {field, string'(line[idx])};
      end
    end
    if (field != "") fields.push_back(field);
  endfunction

  function automatic logic [LpmNodeW-1:0] hex_word(string text);
    logic [LpmNodeW-1:0] value;
    value = '0;
    for (int idx = 0; idx < text.len(); idx++) begin
      byte digit;
      logic [3:0] nibble;
      digit = text[idx];
      if (digit >= "0" && digit <= "9") nibble = 4'(digit - "0");
      else if (digit >= "a" && digit <= "f") nibble = 4'(digit - "a" + 10);
      else if (digit >= "A" && digit <= "F") nibble = 4'(digit - "A" + 10);
      else nibble = 'x;
      value = {value[LpmNodeW-5:0], nibble};
    end
    return value;
  endfunction

  function automatic logic [127:0] hex_value(string text);
    return hex_word(text) [127:0];
  endfunction

  function automatic void case_error(string path, int line, string text);
    $display("FAIL case: %s line %0d: %s", path, line, text);
    $fatal(1, "FAIL case: %s line %0d: %s", path, line, text);
  endfunction

  function automatic void need(string path, int line, string fields[$], int count);
    if (fields.size() < count)
      case_error(path, line, $sformatf("%0d fields, %0d expected", fields.size(), count));
  endfunction

  function automatic void load_keys(string path);
    int fd;
    int line_no;
    string line;
    string fields[$];
    lpm_key_t key;
    keys.delete();
    fd = $fopen(path, "r");
    if (fd == 0) case_error(path, 0, "cannot open");
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (!data_line(line)) continue;
      split(line, fields);
      need(path, line_no, fields, 3);
      key.table_id = kac_lpm_table_t'(fields[0].atoi());
      key.addr = hex_value(fields[1]);
      case (fields[2])
        "ok": key.outcome = ExpectOk;
        "parity": key.outcome = ExpectParity;
        "format": key.outcome = ExpectFormat;
        default: case_error(path, line_no, {"unknown expectation ", fields[2]});
      endcase
      if (fields[0].atoi() >= LpmTables || fields[1].len() != LpmAddrW / 4)
        case_error(path, line_no, "bad table or address");
      keys.push_back(key);
    end
    $fclose(fd);
  endfunction

  function automatic void load_script(string path);
    int fd;
    int line_no;
    string line;
    string fields[$];
    lpm_op_t op;
    ops.delete();
    free_addrs.delete();
    fd = $fopen(path, "r");
    if (fd == 0) case_error(path, 0, "cannot open");
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (!data_line(line)) continue;
      split(line, fields);
      op = '{default: 0, name: "", kind: OpMark};
      op.line = line_no;
      case (fields[0])
        "node": begin
          need(path, line_no, fields, 3);
          op.kind = OpNode;
          op.addr = int'(hex_value(fields[1]));
          if (fields[2].len() != (LpmNodeW + 3) / 4)
            case_error(path, line_no, $sformatf("node word of %0d digits", fields[2].len()));
          op.word = hex_word(fields[2]);
        end
        "root": begin
          need(path, line_no, fields, 3);
          op.kind = OpRoot;
          op.table_id = fields[1].atoi();
          op.value = hex_value(fields[2]) [31:0];
        end
        "add", "set": begin
          need(path, line_no, fields, 5);
          op.kind = fields[0] == "add" ? OpAdd : OpSet;
          op.table_id = fields[1].atoi();
          op.prefix = hex_value(fields[2]);
          op.len = PrefixLenW'(fields[3].atoi());
          op.hop = kac_lpm_hop_t'(hex_value(fields[4]));
        end
        "del": begin
          need(path, line_no, fields, 4);
          op.kind = OpDel;
          op.table_id = fields[1].atoi();
          op.prefix = hex_value(fields[2]);
          op.len = PrefixLenW'(fields[3].atoi());
        end
        "default": begin
          need(path, line_no, fields, 3);
          op.kind = OpDefault;
          op.table_id = fields[1].atoi();
          op.hop = kac_lpm_hop_t'(hex_value(fields[2]));
        end
        "publish": op.kind = OpPublish;
        "drain": op.kind = OpDrain;
        "free": begin
          need(path, line_no, fields, 2);
          op.kind  = OpFree;
          op.first = free_addrs.size();
          op.count = fields.size() - 1;
          for (int idx = 1; idx < fields.size(); idx++)
          free_addrs.push_back(int'(hex_value(fields[idx])));
        end
        "stats": begin
          need(path, line_no, fields, 2 + LpmTables);
          op.kind  = OpStats;
          op.count = fields[1].atoi();
          for (int t = 0; t < LpmTables; t++) op.depth[t] = fields[2+t].atoi();
        end
        "expect_slverr": op.kind = OpExpectSlverr;
        "mark": begin
          need(path, line_no, fields, 2);
          op.kind = OpMark;
          op.name = fields[1];
        end
        default: case_error(path, line_no, {"unknown operation ", fields[0]});
      endcase
      if (op.table_id < 0 || op.table_id >= LpmTables) case_error(path, line_no, "bad table");
      ops.push_back(op);
    end
    $fclose(fd);
  endfunction

  // First operation at or after from that is the given mark, or -1
  function automatic int find_mark(string name, int from = 0);
    for (int idx = from; idx < ops.size(); idx++) begin
      if (ops[idx].kind == OpMark && ops[idx].name == name) return idx;
    end
    return -1;
  endfunction

endpackage
