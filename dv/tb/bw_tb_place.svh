// =============================================================================
// bw_tb_place.svh : EM cuckoo placer with copy-then-delete moves
// =============================================================================

// =============================================================================
// Placer for one EM table
// =============================================================================

// Slots are numbered by place: 0 is choice bank 0, 1 is choice bank 1 and
// 2 is the stash. The placer keeps its own image of the three places and never
// touches the builder's shadow, so a builder version build leaves the EM banks
// alone while the placer owns them.
class bw_em_placer;
  bw_builder       builder;
  bw_rng           rng;
  bit              is_flow;
  int              banks[3];
  int              rows[3];
  int              buckets;
  int              owner[3][];
  bit [WORD_W-1:0] words[$];
  int              at_place[$];
  int              at_row[$];
  int              bucket0[$];
  int              bucket1[$];
  bit              seen[string];

  // search limit and move style
  int              bfs_limit;
  int              pair_pct;

  // statistics
  int              placed;
  int              in_stash;
  int              writes;
  int              moves;
  int              move_cmds;
  int              move_pairs;
  int              longest_path;
  int              last_search;
  bit              last_capped;

  function new(bw_builder builder, bw_rng rng, bit is_flow);
    this.builder = builder;
    this.rng = rng;
    this.is_flow = is_flow;
    buckets = is_flow ? (1 << BW_CFG_BUILD.em_flow_aw) : (1 << BW_CFG_BUILD.em_host_aw);
    for (int p = 0; p < 3; p++) begin
      banks[p] = place_bank(is_flow, p);
      rows[p] = bank_rows(banks[p]);
      owner[p] = new[rows[p]];
      foreach (owner[p][r]) owner[p][r] = -1;
    end
    bfs_limit = 2048;
    pair_pct = 50;
    placed = 0;
    in_stash = 0;
    writes = 0;
    moves = 0;
    move_cmds = 0;
    move_pairs = 0;
    longest_path = 0;
    last_search = 0;
    last_capped = 0;
  endfunction

  function int slots();
    return rows[0] + rows[1] + rows[2];
  endfunction

  // ---------------------------------------------------------------------------
  // Keys and buckets
  // ---------------------------------------------------------------------------

  function string key_text(bit [WORD_W-1:0] word);
    bw_em_host_t h;
    bw_em_flow_t f;
    if (is_flow) begin
      f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
      return $sformatf("%h %h %h %h %h %h %h", f.vrf, f.ipv6, f.src, f.dst, f.sport, f.dport,
                       f.proto);
    end
    h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
    return $sformatf("%h %h %h", h.vrf, h.ipv6, h.dst);
  endfunction

  function bit known(bit [WORD_W-1:0] word);
    return seen.exists(key_text(word));
  endfunction

  static function int place_bank(bit is_flow, int place);
    case (place)
      0: return is_flow ? BK_EM_F0 : BK_EM_H0;
      1: return is_flow ? BK_EM_F1 : BK_EM_H1;
      default: return is_flow ? BK_EM_FSTASH : BK_EM_HSTASH;
    endcase
  endfunction

  static function int bucket_of(bit is_flow, bit [WORD_W-1:0] word, int choice);
    int count;
    count = is_flow ? (1 << BW_CFG_BUILD.em_flow_aw) : (1 << BW_CFG_BUILD.em_host_aw);
    if (is_flow)
      return int'(bw_builder::flow_hash(choice, bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]))) &
             (count - 1);
    return int'(bw_builder::host_hash(choice, bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]))) &
           (count - 1);
  endfunction

  function int bucket(bit [WORD_W-1:0] word, int choice);
    return bucket_of(is_flow, word, choice);
  endfunction

  function int home(int id, int place);
    return place == 0 ? bucket0[id] : bucket1[id];
  endfunction

  function bit [WORD_W-1:0] slot_word(int place, int row);
    if (owner[place][row] < 0) return '0;
    return words[owner[place][row]];
  endfunction

  function int entry_count();
    return words.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Commands, in the builder's queue so they stay in order with its version
  // ---------------------------------------------------------------------------

  function void emit_write(int place, int row, bit [WORD_W-1:0] data);
    bw_cmd cmd;
    int    beats;
    beats = bank_beats(BANK_W'(banks[place]));
    cmd = new();
    cmd.opcode = OP_WRITE;
    cmd.bank = banks[place];
    cmd.addr = row;
    cmd.words.push_back(bw_cmd::header(OP_WRITE, banks[place], row, beats, 0));
    for (int i = 0; i < beats; i++) cmd.words.push_back(data[128*i+:128]);
    builder.out.push_back(cmd);
    writes++;
  endfunction

  // Every relocation copies first and deletes second, either as one MOVE
  // command or as two writes, so the key is always in at least one place.
  function void emit_move(int place, int row, int dst_place, int dst_row);
    int id;
    id = owner[place][row];
    if (rng.chance(pair_pct)) begin
      emit_write(dst_place, dst_row, words[id]);
      emit_write(place, row, '0);
      move_pairs++;
    end else begin
      builder.out.push_back(bw_cmd::move(banks[place], row, banks[dst_place], dst_row));
      move_cmds++;
    end
    owner[dst_place][dst_row] = id;
    owner[place][row] = -1;
    at_place[id] = dst_place;
    at_row[id] = dst_row;
    moves++;
  endfunction

  function void put(int id, int place, int row);
    owner[place][row] = id;
    at_place[id] = place;
    at_row[id] = row;
    emit_write(place, row, words[id]);
    placed++;
    if (place == 2) in_stash++;
  endfunction

  // new live bits for a placed entry, written where it sits now
  function void set_live(int id, bit [1:0] live);
    if (is_flow) words[id][$bits(bw_em_flow_t)-1-:2] = live;
    else words[id][$bits(bw_em_host_t)-1-:2] = live;
    emit_write(at_place[id], at_row[id], words[id]);
  endfunction

  // ---------------------------------------------------------------------------
  // Insertion
  // ---------------------------------------------------------------------------

  function int free_ways(int place, int bucket_index);
    int count;
    count = 0;
    for (int w = 0; w < EM_WAYS; w++) if (owner[place][bucket_index * EM_WAYS + w] < 0) count++;
    return count;
  endfunction

  function int first_free(int place, int bucket_index);
    for (int w = 0; w < EM_WAYS; w++)
      if (owner[place][bucket_index * EM_WAYS + w] < 0) return bucket_index * EM_WAYS + w;
    return -1;
  endfunction

  // Breadth-first search over displacements. Returns the entry id, or -1 when
  // neither a displacement path nor a stash entry is free (nothing is written).
  function int insert(bit [WORD_W-1:0] word);
    int id;
    int b0;
    int b1;
    int free0;
    int free1;
    int node_place[$];
    int node_row[$];
    int node_parent[$];
    bit visited[longint];
    int alt;
    int alt_row;
    int found;
    int free_row;
    int chain[$];
    int next_place;
    int next_row;

    if (known(word)) $fatal(1, "placer: key %s inserted twice", key_text(word));
    b0 = bucket(word, 0);
    b1 = bucket(word, 1);
    free0 = free_ways(0, b0);
    free1 = free_ways(1, b1);

    id = words.size();
    words.push_back(word);
    bucket0.push_back(b0);
    bucket1.push_back(b1);
    at_place.push_back(-1);
    at_row.push_back(-1);

    // a free way in either choice, the emptier bucket first
    if (free0 != 0 || free1 != 0) begin
      if (free0 >= free1) put(id, 0, first_free(0, b0));
      else put(id, 1, first_free(1, b1));
      seen[key_text(word)] = 1;
      return id;
    end

    // displacement search from the eight ways of the two buckets
    for (int w = 0; w < EM_WAYS; w++) begin
      node_place.push_back(0);
      node_row.push_back(b0 * EM_WAYS + w);
      node_parent.push_back(-1);
      visited[longint'(b0 * EM_WAYS + w)] = 1;
      node_place.push_back(1);
      node_row.push_back(b1 * EM_WAYS + w);
      node_parent.push_back(-1);
      visited[(longint'(1) << 32) | longint'(b1 * EM_WAYS + w)] = 1;
    end
    found = -1;
    free_row = -1;
    last_capped = 0;
    for (int n = 0; n < node_place.size() && found < 0; n++) begin
      alt = 1 - node_place[n];
      alt_row = home(owner[node_place[n]][node_row[n]], alt) * EM_WAYS;
      for (int w = 0; w < EM_WAYS; w++) begin
        if (owner[alt][alt_row + w] < 0) begin
          found = n;
          free_row = alt_row + w;
          break;
        end
      end
      if (found >= 0) break;
      for (int w = 0; w < EM_WAYS; w++) begin
        if (visited.exists((longint'(alt) << 32) | longint'(alt_row + w))) continue;
        if (node_place.size() >= bfs_limit) begin
          last_capped = 1;
          break;
        end
        visited[(longint'(alt) << 32) | longint'(alt_row + w)] = 1;
        node_place.push_back(alt);
        node_row.push_back(alt_row + w);
        node_parent.push_back(n);
      end
    end
    last_search = node_place.size();

    if (found >= 0) begin
      // move the far end first, so every key stays findable
      for (int n = found; n >= 0; n = node_parent[n]) chain.push_back(n);
      if (chain.size() > longest_path) longest_path = chain.size();
      next_place = 1 - node_place[found];
      next_row = free_row;
      foreach (chain[k]) begin
        emit_move(node_place[chain[k]], node_row[chain[k]], next_place, next_row);
        next_place = node_place[chain[k]];
        next_row = node_row[chain[k]];
      end
      put(id, next_place, next_row);
      seen[key_text(word)] = 1;
      return id;
    end

    // stash as the last resort
    for (int s = 0; s < rows[2]; s++) begin
      if (owner[2][s] < 0) begin
        put(id, 2, s);
        seen[key_text(word)] = 1;
        return id;
      end
    end

    void'(words.pop_back());
    void'(bucket0.pop_back());
    void'(bucket1.pop_back());
    void'(at_place.pop_back());
    void'(at_row.pop_back());
    return -1;
  endfunction
endclass
