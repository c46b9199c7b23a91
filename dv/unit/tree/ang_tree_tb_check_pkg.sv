package ang_tree_tb_check_pkg;

  import ang_pkg::*;
  import ang_crypto_pkg::*;
  import ang_tree_tb_pkg::*;

  typedef struct {
    node_ctr_t counter;
    bit [BlockWidth-1:0] pad;
  } pad_entry_t;

  class image_check;
    tree_layout layout;
    tree_ref model;
    bit [BlockWidth-1:0] hash_key;

    pad_entry_t pads[line_idx_t][$];
    line_t content_under[line_idx_t][node_ctr_t];
    node_ctr_t request_counter[line_idx_t];
    node_ctr_t okay_counter[line_idx_t];
    bit write_failed[line_idx_t];
    node_ctr_t slot_seen[line_idx_t][int];
    line_t block_images[line_idx_t][$];
    mac_t block_macs_open[line_idx_t][$];
    int writes_in_flight[line_idx_t];
    int reads_in_flight[line_idx_t];
    mac_t previous_mac[line_idx_t];
    string errors[$];

    longint nodes_checked;
    longint blocks_checked;
    longint parents_checked;
    longint pads_seen;
    longint block_mac_writes;
    longint older_block_macs;

    function new(tree_layout layout, tree_ref model);
      this.layout = layout;
      this.model = model;
    endfunction

    function void reset(bit [BlockWidth-1:0] hash_key);
      this.hash_key = hash_key;
      pads.delete();
      content_under.delete();
      request_counter.delete();
      okay_counter.delete();
      write_failed.delete();
      slot_seen.delete();
      block_images.delete();
      block_macs_open.delete();
      writes_in_flight.delete();
      reads_in_flight.delete();
      previous_mac.delete();
    endfunction

    function void error(string message);
      errors.push_back(message);
    endfunction

    function string name(line_idx_t line);
      return layout.describe(line);
    endfunction

    // pad requests
    function void pad_request(pad_req_t req, bit [BlockWidth-1:0] value, longint cycle);
      line_idx_t line;
      pad_entry_t entry;
      pads_seen++;
      if (req.key_sel != PadKeyIntegrity) begin
        error($sformatf("cycle %0d: pad request under K2 of key %0d, the unit uses Ki only", cycle, req.key_id));
      end
      if (req.block[7:0] != DomainMetaPad || req.block[127:112] != '0) begin
        error($sformatf("cycle %0d: pad block %032h is not a D21 block", cycle, req.block));
        return;
      end
      line = line_idx_t'(req.block[55:8]);
      if (layout.place(line).kind != KindBlock && layout.place(line).kind != KindNode) begin
        error($sformatf("cycle %0d: D21 pad names %s", cycle, name(line)));
      end
      entry.counter = req.block[111:56];
      entry.pad = value;
      if (pads.exists(line)) begin
        for (int k = 0; k < pads[line].size(); k++) if (pads[line][k].counter == entry.counter) return;
      end
      pads[line].push_back(entry);
    endfunction

    function bit pad_known(line_idx_t line, node_ctr_t counter);
      if (!pads.exists(line)) return 1'b0;
      for (int k = 0; k < pads[line].size(); k++) if (pads[line][k].counter == counter) return 1'b1;
      return 1'b0;
    endfunction

    // which computed pad the stored MAC was made with
    function bit find_counter(line_idx_t line, line_t hashed, mac_t mac, output node_ctr_t counter);
      bit [BlockWidth-1:0] hash;
      counter = '0;
      if (!pads.exists(line)) return 1'b0;
      hash = ghash_line(hash_key, hashed);
      for (int k = 0; k < pads[line].size(); k++) begin
        if (trunc56(hash ^ pads[line][k].pad) == mac) begin
          counter = pads[line][k].counter;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void bind_content(line_idx_t line, node_ctr_t counter, line_t hashed, longint cycle);
      if (content_under.exists(line) && content_under[line].exists(counter) &&
          content_under[line][counter] != hashed) begin
        error($sformatf("cycle %0d: %s written with two contents under parent counter %0h", cycle,
                        name(line), counter));
      end
      content_under[line][counter] = hashed;
      request_counter[line] = counter;
      model.claim_source(major_t'(counter), $sformatf("counter of line %0h", line),
                         $sformatf("cycle %0d: write-back of %s", cycle, name(line)));
    endfunction

    // memory transactions
    function void read_request(line_idx_t line, longint cycle);
      meta_place_t where;
      where = layout.place(line);
      if (where.kind == KindOutside) error($sformatf("cycle %0d: metadata read of %s", cycle, name(line)));
      if (writes_in_flight.exists(line) && writes_in_flight[line] > 0) begin
        error($sformatf("cycle %0d: read of %s while a write to it is in flight", cycle, name(line)));
      end
      reads_in_flight[line] = (reads_in_flight.exists(line) ? reads_in_flight[line] : 0) + 1;
    endfunction

    function void read_done(line_idx_t line);
      if (reads_in_flight.exists(line)) reads_in_flight[line]--;
    endfunction

    function void write_done(line_idx_t line, bit okay, bit second_failure);
      if (writes_in_flight.exists(line)) writes_in_flight[line]--;
      if (okay) begin
        if (request_counter.exists(line)) okay_counter[line] = request_counter[line];
        if (write_failed.exists(line)) write_failed.delete(line);
      end else if (second_failure) begin
        write_failed[line] = 1'b1;
      end
    endfunction

    function void write_request(line_idx_t line, line_t data, strb_t strb, longint cycle);
      meta_place_t where;
      where = layout.place(line);
      if (where.kind == KindOutside) begin
        error($sformatf("cycle %0d: metadata write of %s", cycle, name(line)));
        return;
      end
      // A tree line below a zero counter may be fetched and its data ignored,
      // so only a MAC line's fill rules out a write to it.
      if (where.kind == KindMac && reads_in_flight.exists(line) && reads_in_flight[line] > 0) begin
        error($sformatf("cycle %0d: write to %s while a read of it is in flight", cycle, name(line)));
      end
      if (writes_in_flight.exists(line) && writes_in_flight[line] > 0) begin
        error($sformatf("cycle %0d: second write to %s while one is in flight", cycle, name(line)));
      end
      writes_in_flight[line] = (writes_in_flight.exists(line) ? writes_in_flight[line] : 0) + 1;
      case (where.kind)
        KindMac: mac_line_write(line, where.index, data, strb, cycle);
        KindBlock: block_write(line, where.index, data, strb, cycle);
        KindNode: node_write(line, where.level, where.index, data, strb, cycle);
        default: ;
      endcase
    endfunction

    function void mac_line_write(line_idx_t line, longint index, line_t data, strb_t strb, longint cycle);
      line_idx_t data_line;
      mac_t value;
      for (int field = 0; field < 9; field++) begin
        bit [MacFieldBytes-1:0] enables;
        enables = strb[MacFieldBytes*field+:MacFieldBytes];
        if (enables != '0 && enables != '1) begin
          error($sformatf("cycle %0d: %s field %0d written with strobes %b", cycle, name(line), field, enables));
        end
      end
      if (strb[63] && data[8*63+:8] != 8'h00) begin
        error($sformatf("cycle %0d: %s byte 63 written as %02h", cycle, name(line), data[8*63+:8]));
      end
      for (int field = 0; field < 8; field++) begin
        if (!strb[MacFieldBytes*field]) continue;
        data_line = line_idx_t'((layout.range_base + (addr_t'(index) << 9) + (addr_t'(field) << 6)) >> 6);
        value = mac_field(data, field);
        if (value != model.expected_mac(data_line) &&
            !(previous_mac.exists(data_line) && previous_mac[data_line] == value)) begin
          error($sformatf("cycle %0d: %s field %0d written as %0h, the stored MAC of line %0h is %0h",
                          cycle, name(line), field, value, line_addr(data_line),
                          model.expected_mac(data_line)));
        end
      end
      if (strb[56]) begin
        value = mac_field(data, 8);
        if ((index & 7) != 0) begin
          if (value != '0) error($sformatf("cycle %0d: %s bytes 56 to 62 written as %0h", cycle, name(line), value));
        end else begin
          block_mac_writes++;
          block_mac_written(layout.block_line(index >> 3), value, cycle);
        end
      end
    endfunction

    // a block's MAC belongs to its newest image, or to one not yet written
    function bit match_block(line_idx_t block, mac_t value, longint cycle);
      node_ctr_t counter;
      line_t newest;
      if (!block_images.exists(block)) return 1'b0;
      newest = block_images[block][block_images[block].size()-1];
      if (!find_counter(block, newest, value, counter)) return 1'b0;
      blocks_checked++;
      bind_content(block, counter, newest, cycle);
      return 1'b1;
    endfunction

    function bit matches_older_image(line_idx_t block, mac_t value);
      node_ctr_t counter;
      if (!block_images.exists(block)) return 1'b0;
      for (int k = 0; k < block_images[block].size() - 1; k++) begin
        if (find_counter(block, block_images[block][k], value, counter)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void block_mac_written(line_idx_t block, mac_t value, longint cycle);
      if (value == '0 && !block_images.exists(block)) return;
      if (match_block(block, value, cycle)) return;
      // A MAC line written back while it stays cached may still carry the
      // previous image's MAC, and the newer one follows in a later write.
      if (matches_older_image(block, value)) begin
        older_block_macs++;
        return;
      end
      block_macs_open[block].push_back(value);
    endfunction

    function void block_write(line_idx_t block, longint page, line_t data, strb_t strb, longint cycle);
      mac_t still[$];
      if (strb != '1) error($sformatf("cycle %0d: %s written with strobes %h", cycle, name(block), strb));
      block_images[block].push_back(data);
      if (block_images[block].size() > 6) void'(block_images[block].pop_front());
      if (!block_macs_open.exists(block)) return;
      for (int k = 0; k < block_macs_open[block].size(); k++) begin
        if (!match_block(block, block_macs_open[block][k], cycle)) still.push_back(block_macs_open[block][k]);
      end
      block_macs_open[block] = still;
    endfunction

    function void node_write(line_idx_t line, int level, longint index, line_t data, strb_t strb, longint cycle);
      node_ctr_t counter;
      line_idx_t child;
      node_ctr_t value;
      nodes_checked++;
      if (strb != '1) error($sformatf("cycle %0d: %s written with strobes %h", cycle, name(line), strb));
      if (data[8*63+:8] != 8'h00) error($sformatf("cycle %0d: %s byte 63 written as %02h", cycle, name(line), data[8*63+:8]));
      if (!find_counter(line, node_hashed(data), node_mac_field(data), counter)) begin
        error($sformatf("cycle %0d: %s written with MAC %0h, which matches no D21 pad the unit computed for it",
                        cycle, name(line), node_mac_field(data)));
      end else begin
        bind_content(line, counter, node_hashed(data), cycle);
      end

      // each child must already be in memory under the counter written here
      for (int slot = 0; slot < 8; slot++) begin
        value = node_counter(data, slot);
        child = layout.child_line(level, index, slot);
        if (value != '0 && !(slot_seen.exists(line) && slot_seen[line].exists(slot) && slot_seen[line][slot] == value)) begin
          model.claim_source(major_t'(value), $sformatf("counter of line %0h", child),
                             $sformatf("cycle %0d: write-back of %s slot %0d", cycle, name(line), slot));
        end
        slot_seen[line][slot] = value;
        if (value == '0) continue;
        parents_checked++;
        if (writes_in_flight.exists(child) && writes_in_flight[child] > 0) begin
          error($sformatf("cycle %0d: %s written back while its child %s still waits for its B", cycle,
                          name(line), name(child)));
          continue;
        end
        if (level == 1) begin
          if (!pad_known(child, value)) begin
            error($sformatf("cycle %0d: %s holds counter %0h for %s, which was never used for a MAC", cycle,
                            name(line), value, name(child)));
          end
        end else if (!write_failed.exists(child)) begin
          if (!okay_counter.exists(child)) begin
            error($sformatf("cycle %0d: %s holds counter %0h for %s, which was never written back", cycle,
                            name(line), value, name(child)));
          end else if (okay_counter[child] != value) begin
            error($sformatf("cycle %0d: %s holds counter %0h for %s, whose image in memory is under %0h", cycle,
                            name(line), value, name(child), okay_counter[child]));
          end
        end
      end
    endfunction

    function void note_store(line_idx_t line, mac_t old_value);
      previous_mac[line] = old_value;
    endfunction

    function int open_block_macs();
      int count;
      count = 0;
      foreach (block_macs_open[block]) count += block_macs_open[block].size();
      return count;
    endfunction
  endclass

endpackage
