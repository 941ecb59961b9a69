// Token schedule of the context manager

// Next slot, round-robin from rr, that may issue and whose last token is at least 32 cycles old
function automatic int pick_slot(inout int rr);
  int slot;
  for (int i = 0; i < n_slots; i++) begin
    slot = (rr + i) % n_slots;
    if (slot_ready(slot) && cycle - s_last_issue[slot] >= 32) begin
      rr = slot + 1;
      return slot;
    end
  end
  return -1;
endfunction
