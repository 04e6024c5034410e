// atomic operations on the line value, applied in the home's order of the line
function automatic logic [63:0] sb_atomic_value(logic [`BZ_AOP_W-1:0] aop, bit wide, logic [63:0] old,
                                                logic [63:0] operand, logic [63:0] compare);
  logic [63:0] mask;
  logic [63:0] current;
  logic [63:0] given;
  bit less_signed;
  bit less_unsigned;
  mask    = wide ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
  current = old & mask;
  given   = operand & mask;
  less_unsigned = current < given;
  if (wide) less_signed = $signed(current) < $signed(given);
  else less_signed = $signed(current[31:0]) < $signed(given[31:0]);
  case (aop)
    `BZ_AOP_ADD:  return (current + given) & mask;
    `BZ_AOP_SMIN: return less_signed ? current : given;
    `BZ_AOP_SMAX: return less_signed ? given : current;
    `BZ_AOP_UMIN: return less_unsigned ? current : given;
    `BZ_AOP_UMAX: return less_unsigned ? given : current;
    `BZ_AOP_SWAP: return given;
    `BZ_AOP_CAS:  return current == (compare & mask) ? given : current;
    default:      return current;
  endcase
endfunction

// little-endian value at a byte offset, zero-extended
function automatic logic [63:0] sb_atomic_old(logic [511:0] line, bit wide, logic [5:0] offset);
  if (wide) return line[8*int'(offset)+:64];
  return {32'd0, line[8*int'(offset)+:32]};
endfunction

function automatic logic [511:0] sb_atomic_line(logic [511:0] line, bit wide, logic [5:0] offset,
                                                logic [63:0] value);
  logic [511:0] updated;
  updated = line;
  if (wide) updated[8*int'(offset)+:64] = value;
  else updated[8*int'(offset)+:32] = value[31:0];
  return updated;
endfunction

// The result is checked against the line value the stores have left, and the new value
// becomes the line's golden value. No agent may hold the line once the result is out.
function automatic void sb_atomic(int agent, logic [`BZ_LA_W-1:0] la, logic [`BZ_AOP_W-1:0] aop, bit wide,
                                  logic [5:0] offset, logic [63:0] operand, logic [63:0] compare,
                                  logic [63:0] old, bit err);
  logic [63:0] expected;
  logic [511:0] updated;
  if (sb_line_state.exists(la))
    sb_error($sformatf("scoreboard: atomic of agent %0d on %s returns while agents still hold it (states %h)",
                       agent, sb_line_name(la), sb_line_state[la]));
  if (err) return;
  sb_history_start(la);
  sb_checks++;
  expected = sb_atomic_old(sb_golden[la], wide, offset);
  if (old !== expected)
    sb_error($sformatf("scoreboard: atomic aop %0d of agent %0d on %s offset %0d returned %h, expected %h",
                       aop, agent, sb_line_name(la), offset, old, expected));
  updated = sb_atomic_line(sb_golden[la], wide, offset,
                           sb_atomic_value(aop, wide, expected, operand, compare));
  sb_golden[la] = updated;
  sb_history[la].push_back(updated);
  if (sb_history[la].size() > SB_HIST_DEPTH) begin
    void'(sb_history[la].pop_front());
    sb_history_base[la]++;
  end
endfunction

// The line's value history starts when the atomic is sent, because its memory write
// can land before the result reaches the agent.
function automatic void sb_atomic_sent(logic [`BZ_LA_W-1:0] la);
  sb_history_start(la);
endfunction
