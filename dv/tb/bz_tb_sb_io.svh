// i/o accesses: a read returns some value the line held from its AR on, a write
// makes a new value at its memory write

function automatic int unsigned sb_io_read_mark(logic [`BZ_LA_W-1:0] la);
  return sb_history_end(la) - 1;
endfunction

function automatic void sb_io_read(logic [`BZ_LA_W-1:0] la, int unsigned first, logic [511:0] value,
                                   logic [63:0] mask, string what);
  int unsigned last;
  bit found;
  logic [511:0] bits;
  sb_history_start(la);
  for (int b = 0; b < 64; b++) bits[8*b+:8] = {8{mask[b]}};
  last  = sb_history_end(la) - 1;
  found = 0;
  if (first < sb_history_base[la]) first = sb_history_base[la];
  sb_checks++;
  for (int unsigned index = first; index <= last; index++) begin
    if ((sb_history[la][index-sb_history_base[la]] & bits) === (value & bits)) found = 1;
  end
  if (!found) begin
    sb_error($sformatf("scoreboard: %s of %s got %h under mask %h, not a value held since its AR (latest %h)", what,
                       sb_line_name(la), value, mask, sb_golden[la]));
  end
endfunction

// true when the line held the value under the mask at some point from history index first on
function automatic bit sb_io_held_since(logic [`BZ_LA_W-1:0] la, int unsigned first, logic [511:0] value,
                                        logic [63:0] mask);
  int unsigned last;
  logic [511:0] bits;
  sb_history_start(la);
  for (int b = 0; b < 64; b++) bits[8*b+:8] = {8{mask[b]}};
  last = sb_history_end(la) - 1;
  if (first < sb_history_base[la]) first = sb_history_base[la];
  for (int unsigned index = first; index <= last; index++)
    if ((sb_history[la][index-sb_history_base[la]] & bits) === (value & bits)) return 1;
  return 0;
endfunction

function automatic void sb_io_write(logic [`BZ_LA_W-1:0] la, logic [511:0] value);
  logic [2*SB_AGENTS-1:0] states;
  states = sb_line_state.exists(la) ? sb_line_state[la] : '0;
  if (states != '0) sb_error($sformatf("scoreboard: I/O write of %s commits while agents hold it (%h)", sb_line_name(la), states));
  sb_history_start(la);
  sb_golden[la] = value;
  sb_history[la].push_back(value);
  if (sb_history[la].size() > SB_HIST_DEPTH) begin
    void'(sb_history[la].pop_front());
    sb_history_base[la]++;
  end
endfunction

function automatic logic [511:0] sb_line_value(logic [`BZ_LA_W-1:0] la);
  sb_history_start(la);
  return sb_golden[la];
endfunction
