// Transaction-level dedup store: what each chunk may hold, and when

class cbg_ref_write;
  content_t content;
  longint unsigned submit;
  longint unsigned complete;
  bit done;
  // Set when the command failed and this chunk may or may not have taken effect
  bit maybe;
  int unsigned serial;
  // Listed once among the writes a FUA or Flush completion made durable
  bit durable;
endclass

class cbg_ref_store;
  // Content at the last quiescent point, zero where absent
  content_t settled[longint unsigned];
  cbg_ref_write history[longint unsigned][$];

  function longint unsigned key(int unsigned ns, longint unsigned chunk);
    return (longint'(ns) << 48) | chunk;
  endfunction

  function void clear();
    settled.delete();
    history.delete();
  endfunction

  function cbg_ref_write write_submitted(int unsigned ns, longint unsigned chunk, content_t content,
                                         int unsigned serial);
    cbg_ref_write record = new();
    record.content = content;
    record.submit  = tb_cycle;
    record.serial  = serial;
    history[key(ns, chunk)].push_back(record);
    return record;
  endfunction

  function void write_completed(cbg_ref_write record, bit maybe);
    record.done = 1;
    record.complete = tb_cycle;
    record.maybe = maybe;
  endfunction

  // A command that was never fetched leaves no trace
  function void forget(int unsigned serial);
    foreach (history[k]) begin
      cbg_ref_write records[$] = history[k];
      cbg_ref_write kept[$];
      foreach (records[i]) if (records[i].serial != serial) kept.push_back(records[i]);
      history[k] = kept;
    end
  endfunction

  // A chunk write that cannot have taken effect
  function void drop_write(cbg_ref_write record);
    foreach (history[k]) begin
      cbg_ref_write records[$] = history[k];
      foreach (records[i]) begin
        if (records[i] == record) begin
          history[k].delete(i);
          return;
        end
      end
    end
  endfunction

  // After an unplanned reset every write in flight may or may not have landed
  function void abandon_in_flight();
    foreach (history[k]) begin
      cbg_ref_write records[$] = history[k];
      foreach (records[i]) begin
        if (!records[i].done) begin
          records[i].done = 1;
          records[i].complete = tb_cycle;
          records[i].maybe = 1;
        end
      end
    end
  endfunction

  // Contents a read of [submit, complete] may return: the writes completed
  // before it that no later completed write follows in real time, and every
  // write that was in flight at some point of the read's life
  // A write whose completion the host saw in the cycle a later command was
  // submitted had committed before that command was fetched, so the later one
  // supersedes it
  function void candidates(int unsigned ns, longint unsigned chunk, longint unsigned submit,
                           longint unsigned complete, ref content_t result[$]);
    longint unsigned k = key(ns, chunk);
    cbg_ref_write records[$];
    bit dominated;
    bit any_sure = 0;
    result.delete();
    if (history.exists(k)) records = history[k];
    foreach (records[i]) begin
      cbg_ref_write w = records[i];
      if (w.done && w.complete <= submit) begin
        dominated = 0;
        foreach (records[j]) begin
          cbg_ref_write later = records[j];
          if (later.done && !later.maybe && later.complete <= submit && w.complete <= later.submit) begin
            dominated = 1;
          end
        end
        if (!w.maybe) any_sure = 1;
        if (!dominated) add_unique(result, w.content);
      end else if (w.submit < complete) begin
        add_unique(result, w.content);
      end
    end
    if (!any_sure) add_unique(result, settled.exists(k) ? settled[k] : content_t'(0));
  endfunction

  // Every content the chunk held since the last quiescent point
  function void history_contents(int unsigned ns, longint unsigned chunk, ref content_t result[$]);
    longint unsigned k = key(ns, chunk);
    add_unique(result, settled.exists(k) ? settled[k] : content_t'(0));
    if (history.exists(k)) foreach (history[k][i]) add_unique(result, history[k][i].content);
  endfunction

  // A write and every write of the same chunk that had not completed when
  // it was submitted
  function void not_before(int unsigned ns, longint unsigned chunk, cbg_ref_write write,
                           ref content_t result[$]);
    longint unsigned k = key(ns, chunk);
    result.delete();
    result.push_back(write.content);
    if (history.exists(k)) begin
      foreach (history[k][i]) begin
        cbg_ref_write other = history[k][i];
        if (!other.done || other.complete >= write.submit) add_unique(result, other.content);
      end
    end
  endfunction

  function void add_unique(ref content_t list[$], input content_t content);
    foreach (list[i]) if (list[i] == content) return;
    list.push_back(content);
  endfunction

  // At a quiescent point the observed content replaces the history
  function void settle(int unsigned ns, longint unsigned chunk, content_t content);
    longint unsigned k = key(ns, chunk);
    history.delete(k);
    if (content == 0) settled.delete(k);
    else settled[k] = content;
  endfunction

  function bit busy(int unsigned ns, longint unsigned chunk);
    longint unsigned k = key(ns, chunk);
    cbg_ref_write records[$];
    if (!history.exists(k)) return 0;
    records = history[k];
    foreach (records[i]) if (!records[i].done) return 1;
    return 0;
  endfunction

  // Drop records that a later sure write follows, once no open read can see them
  function void prune(longint unsigned oldest_open_read);
    foreach (history[k]) begin
      cbg_ref_write records[$] = history[k];
      cbg_ref_write kept[$];
      if (records.size() < 8) continue;
      foreach (records[i]) begin
        bit drop = 0;
        foreach (records[j]) begin
          if (records[j].done && !records[j].maybe && records[j].complete < oldest_open_read &&
              records[i].done && records[i].complete <= records[j].submit) begin
            drop = 1;
          end
        end
        if (!drop) kept.push_back(records[i]);
      end
      history[k] = kept;
    end
  endfunction
endclass
