    // -------------------------------------------------------------------------
    // Interrupt recognition and entry, included in fdsp_ref_model
    // -------------------------------------------------------------------------

    // Vector recognized at this boundary, -1 for none
    int irq_vector = -1;
    int irq_taken_at_target = 0;
    int irq_count[16];
    int irq_log_vector[$];
    bit [31:0] irq_log_addr[$];

    function string irq_name(int vector);
      if (vector == 1) return "NMI";
      return $sformatf("INT%0d", vector);
    endfunction

    function bit irq_return_in_flight();
      foreach (queue[i]) if (queue[i].kind == KIND_IRP || queue[i].kind == KIND_NRP) return 1;
      return 0;
    endfunction

    // Highest-priority interrupt that status (a CSR value) lets through
    function int irq_pick(bit [31:0] status, bit ignore_return = 0);
      if (!ignore_return && irq_return_in_flight() || !status[2]) return -1;
      if (ifr[1]) return 1;
      if (!status[0]) return -1;
      for (int vector = 4; vector <= 15; vector++) if (ifr[vector] && ier[vector]) return vector;
      return -1;
    endfunction

    // CSR as recognition sees it. A return's target packet already sees the GIE or
    // NMIE that the return restores there.
    function bit [31:0] irq_status();
      bit [31:0] restored;
      restored = csr;
      if (restore_kind == KIND_IRP) restored[0] = csr[1];
      if (restore_kind == KIND_NRP) restored[2] = 1'b1;
      return restored;
    endfunction

    // Called at the end of begin_cycle()
    function void irq_recognize();
      irq_vector = irq_pick(irq_status());
      if (irq_vector < 0 && irq_return_in_flight()) irq_hold(held_by_return, 1);
      else if (irq_vector < 0) held_by_return = '{0, 0};
    endfunction

    // Note an interrupt that would be recognized but for a NOP or a return in flight
    function void irq_hold(ref bit held[2], input bit ignore_return = 0);
      int vector;
      vector = irq_pick(irq_status(), ignore_return);
      if (vector >= 0) held[vector == 1] = 1'b1;
    endfunction

    // A packet in E1 of this cycle is a boundary
    function bit irq_boundary();
      if (expected == EXP_NOP) return 0;
      return !waiting || may_leave_wait();
    endfunction

    // Why vector may not be taken now
    function string irq_why_not(int vector);
      string why;
      bit [31:0] status;
      status = irq_status();
      why = "";
      if (irq_return_in_flight()) why = {why, " return in flight"};
      if (!status[2]) why = {why, " NMIE clear"};
      if (vector == 1) begin
        if (!ifr[1]) why = {why, " flag clear"};
      end else begin
        if (!status[0]) why = {why, " GIE clear"};
        if (!ifr[vector]) why = {why, " flag clear"};
        if (!ier[vector]) why = {why, " enable clear"};
        if (ifr[1] && status[2]) why = {why, " NMI pending"};
        for (int higher = 4; higher < vector; higher++)
        if (ifr[higher] && ier[higher]) why = {why, $sformatf(" INT%0d pending", higher)};
      end
      return why;
    endfunction

    // Highest flagged line, enables ignored
    function int irq_flagged();
      if (ifr[1]) return 1;
      for (int vector = 4; vector <= 15; vector++) if (ifr[vector]) return vector;
      return -1;
    endfunction

    // Take the interrupt at the packet of this cycle
    function void run_interrupt(int vector);
      int k;
      int nmi;
      bit [31:0] status;
      bit [31:0] targets[5];
      bit [31:0] addr;
      ctl_write_t keep_hw[$];

      // Apply a return landing at this packet first
      if (restore_kind == KIND_IRP) csr[0] = csr[1];
      if (restore_kind == KIND_NRP) csr[2] = 1'b1;
      foreach (pending_hw[i])
      if (pending_hw[i].num != HW_GIE_RESTORE && pending_hw[i].num != HW_NMIE_SET)
        keep_hw.push_back(pending_hw[i]);
      pending_hw = keep_hw;

      // Note the state the interrupt meets for the cover points
      nmi = vector == 1;
      events[EV_VECTOR_FIRST+(nmi ? 0 : vector-3)] = 1'b1;
      foreach (queue[i]) begin
        k = queue[i].due - cycle;
        if (k >= 1 && k <= 5) events[EV_SLOT_FIRST+2*(5-k)+nmi] = 1'b1;
      end
      if (held_by_nop[nmi]) events[EV_NOP+nmi] = 1'b1;
      if (held_by_return[nmi]) events[EV_RETURN+nmi] = 1'b1;
      if (stalled) events[EV_STALL+nmi] = 1'b1;
      if (restore_kind >= 0) events[EV_TARGET+nmi] = 1'b1;
      if (expected != EXP_NOP && expected_cause != EXC_NONE) events[EV_ILLEGAL+nmi] = 1'b1;
      if (nmi && restore_kind == KIND_NRP && restored_owner == 2) events[EV_NMI_AFTER_EXC] = 1'b1;
      held_by_nop = '{0, 0};
      held_by_return = '{0, 0};
      if (nmi) nrp_owner = 1;

      // Save the branches in flight relative to this packet
      addr = expected_addr & 32'hFFFF_FFFE;
      status = 0;
      foreach (targets[i]) targets[i] = 0;
      foreach (queue[i]) begin
        k = queue[i].due - cycle;
        if (k >= 1 && k <= 5) begin
          status[k-1] = 1'b1;
          status[2*k+3+:2] = queue[i].kind[1:0];
          targets[k-1] = queue[i].target & 32'hFFFF_FFFE;
        end
      end

      if (vector == 1) begin
        nrp  = addr;
        nrqs = status;
        nrqt = targets;
        csr[2] = 1'b0;
        ifr[1] = 1'b0;
      end else begin
        irp  = addr;
        irqs = status;
        irqt = targets;
        csr[1] = csr[0];
        csr[0] = 1'b0;
        ifr[vector] = 1'b0;
      end
      queue.delete();
      nop_left = 0;
      waiting  = 1;
      point_at(vtb + 32 * vector);
      irq_count[vector]++;
      irq_log_vector.push_back(vector);
      irq_log_addr.push_back(addr);
      if (trace)
        $display("model: cycle %0d %s taken at %h, saved status %h", cycle, irq_name(vector), addr,
                 status);
      cycle++;
    endfunction

    // Follow the design at a boundary. Returns 1 when an interrupt was taken here;
    // problem is empty or holds a rule the design broke.
    function bit irq_follow(logic valid, logic kill, logic [31:0] addr, output string problem);
      int vector;
      bit issued, annulled;
      problem = "";
      if (!irq_boundary()) return 0;
      issued = valid === 1'b1 && kill === 1'b0;
      annulled = valid === 1'b1 && kill === 1'b1;

      if (annulled && (!waiting || addr == expected_addr)) begin
        vector = irq_vector;
        if (vector >= 0 && restore_kind >= 0) irq_taken_at_target++;
        if (vector < 0) begin
          // An exception, or an annul the other checks report
          if (expected_cause != EXC_NONE || waiting) return 0;
          vector = irq_flagged();
          if (vector < 0) return 0;
          problem = $sformatf(
              "%s taken at %h, where it may not be taken:%s", irq_name(vector), addr, irq_why_not(
              vector));
        end else if (addr != expected_addr) begin
          problem = $sformatf("%s boundary expected at %h, annulled %h", irq_name(vector),
                              expected_addr, addr);
        end
        run_interrupt(vector);
        return 1;
      end

      if (issued && irq_vector >= 0)
        problem = $sformatf(
            "%s recognizable at packet %h, which issued instead", irq_name(irq_vector), expected_addr);
      return 0;
    endfunction
