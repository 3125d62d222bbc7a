// Op decode shared by the data-stage units.
package cb_data_pkg;
  import cb_pkg::*;

  // Decoded D3 op
  typedef struct packed {
    logic read_hit;
    logic write_hit;
    logic tag_err;
    logic reloc;      // an SAE relocation moves nothing and is not counted here
    logic install;
    logic evicts;
    logic frees;      // SAE victim of an install, drop or relocation
    logic drops_tag;
    logic maint;
    logic hit_op;     // read hit, write hit or moving relocation
  } d3_flags_t;

  // These functions read a few fields of a whole line index or pipe struct.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ClusterW-1:0] cluster_of(line_idx_t line);
    return line[LineInClusterW+:ClusterW];
  endfunction

  function automatic logic is_act(cb_pipe_t op, k_act_e act);
    return op.valid && (op.act == act);
  endfunction

  function automatic logic evicts(cb_pipe_t op);
    return is_act(op, ActAlloc) && op.avictim;
  endfunction

  // A dropped install has had its tag written at T3 and its SAE victim
  // chosen, so both are undone or carried out at D3. Its line is not written.
  function automatic logic drops(cb_pipe_t op);
    return is_act(op, ActDrop) && (op.op.kind == OpInstall);
  endfunction

  function automatic logic frees_sae(cb_pipe_t op);
    return (is_act(op, ActInstall) || drops(op) || is_act(op, ActReloc)) && op.sae;
  endfunction

  function automatic logic drops_tag(cb_pipe_t op);
    return drops(op) && op.ins_valid;
  endfunction

  function automatic logic maintains(cb_pipe_t op);
    return is_act(op, ActMaint);
  endfunction

  function automatic logic cleans(cb_pipe_t op);
    return maintains(op) && op.op.mop != MaintInval;
  endfunction

  function automatic line_idx_t main_line(cb_pipe_t op);
    case (op.act)
      ActReadHit, ActWriteHit: return op.hit_line;
      ActAlloc: return op.aline;
      ActInstall, ActDrop, ActReloc: return op.op.dline;
      ActMaint: return (op.op.kind == OpMaintAddr) ? op.hit_line : op.op.dline;
      default: return '0;
    endcase
  endfunction

  function automatic line_idx_t read_line(cb_pipe_t op);
    return frees_sae(op) ? op.sae_dline : main_line(op);
  endfunction

  function automatic logic reads_rptr(cb_pipe_t op);
    return is_act(op, ActReadHit) || is_act(op, ActWriteHit) || is_act(op, ActReloc) ||
        evicts(op) || frees_sae(op) || maintains(op);
  endfunction

  // A full-line write does not need the old data.
  function automatic logic reads_data(cb_pipe_t op);
    return is_act(op, ActReadHit) || (is_act(op, ActWriteHit) && !(&op.op.mask)) || evicts(op) ||
        frees_sae(op) || cleans(op);
  endfunction

  function automatic logic declares(cb_pipe_t op, line_idx_t line);
    return (evicts(op) && op.aline == line) || (frees_sae(op) && op.sae_dline == line) ||
        (drops_tag(op) && op.op.dline == line) || (is_act(op, ActReloc) && op.op.dline == line) ||
        (maintains(op) && main_line(op) == line);
  endfunction

  // Ops that the victim tracker takes at D3, before the reverse pointer is checked
  function automatic logic may_track(cb_pipe_t op);
    return is_act(op, ActReadHit) || is_act(op, ActWriteHit) || is_act(op, ActReloc) ||
        evicts(op) || frees_sae(op) || drops_tag(op) || maintains(op);
  endfunction

  function automatic d3_flags_t decode_d3(cb_pipe_t op);
    d3_flags_t flags;
    flags.read_hit  = is_act(op, ActReadHit);
    flags.write_hit = is_act(op, ActWriteHit);
    flags.tag_err   = is_act(op, ActTagErr);
    flags.reloc     = is_act(op, ActReloc) && !op.sae;
    flags.install   = is_act(op, ActInstall);
    flags.evicts    = evicts(op);
    flags.frees     = frees_sae(op);
    flags.drops_tag = drops_tag(op);
    flags.maint     = maintains(op);
    flags.hit_op    = flags.read_hit || flags.write_hit || flags.reloc;
    return flags;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
