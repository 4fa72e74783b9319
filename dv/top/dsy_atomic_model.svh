// Atomics in the reference model, included in dsy_tb_pkg

  function automatic int atomic_bytes(bit [2:0] atype);
    case (atype)
      ATYPE_I64: return 8;
      ATYPE_I32, ATYPE_F32: return 4;
      default: return 2;
    endcase
  endfunction

  function automatic bit atomic_is_fp(bit [2:0] atype);
    return atype == ATYPE_F32 || atype == ATYPE_F16 || atype == ATYPE_BF16;
  endfunction

  // Operation and type that do not go together, or a misaligned address
  function automatic bit atomic_malformed(bit [3:0] aop, bit [2:0] atype, bit [47:0] addr);
    if (atype > ATYPE_BF16 || aop > AOP_FMAX) return 1;
    if (atomic_is_fp(atype) != (aop >= AOP_FADD)) return 1;
    return (addr & 48'(atomic_bytes(atype) - 1)) != 0;
  endfunction

  function automatic bit [63:0] atomic_int_apply(bit [3:0] aop, int n, bit [63:0] old,
                                                 bit [63:0] operand, bit [63:0] cmp);
    bit [63:0] keep = (n == 8) ? '1 : 64'hFFFF_FFFF;
    bit signed [63:0] so, sa;
    bit [63:0] r;
    old = old & keep;
    operand = operand & keep;
    cmp = cmp & keep;
    so = (n == 8) ? $signed(old) : 64'($signed(old[31:0]));
    sa = (n == 8) ? $signed(operand) : 64'($signed(operand[31:0]));
    case (aop)
      AOP_ADD: r = old + operand;
      AOP_SMIN: r = (sa < so) ? operand : old;
      AOP_SMAX: r = (sa > so) ? operand : old;
      AOP_UMIN: r = (operand < old) ? operand : old;
      AOP_UMAX: r = (operand > old) ? operand : old;
      AOP_AND: r = old & operand;
      AOP_OR: r = old | operand;
      AOP_XOR: r = old ^ operand;
      AOP_XCHG: r = operand;
      AOP_CAS: r = (old == cmp) ? operand : old;
      default: r = old;
    endcase
    return r & keep;
  endfunction

  // Floating-point atomics are replayed outside the simulator in commit order
  typedef struct {
    byte kind;
    bit [47:0] addr;
    bit [2:0] atype;
    bit [3:0] aop;
    bit [63:0] operand;
    bit [63:0] value;
    bit filled;
  } fp_rec_t;

  fp_rec_t fp_log[$];
  bit [2:0] fp_words[bit [47:0]];
  bit fp_lost[bit [47:0]];
  bit [7:0] fp_taken[bit [41:0]];
  int st_fp_atomic, st_int_atomic, st_atomic_poison, st_atomic_unknown;
  int atomic_seen[16][8];

  function automatic bit overlaps(bit [47:0] a, int na, bit [47:0] b, int nb);
    return a < b + 48'(nb) && b < a + 48'(na);
  endfunction

  // A plain write or an integer atomic over bytes of tracked floating-point words
  function automatic void fp_touch(bit [41:0] h, bit [63:0] mask, bit known);
    bit [47:0] drop[$];
    foreach (fp_words[a])
      if (a[47:6] == h) begin
        int n = atomic_bytes(fp_words[a]);
        bit [63:0] lane = ((64'h1 << n) - 1) << a[5:0];
        if ((mask & lane) == 0) continue;
        drop.push_back(a);
        if ((mask & lane) == lane && known) fp_lost.delete(a);
        else fp_lost[a] = 1'b1;
      end
    foreach (drop[i]) fp_words.delete(drop[i]);
  endfunction

  function automatic void atomic_accept(dsy_req r);
    int n = atomic_bytes(r.atype);
    bit [5:0] off = r.addr[5:0];
    bit [63:0] m = ((64'h1 << n) - 1) << off;
    bit [511:0] d = 512'(r.beat_data[0][63:0] & ((n == 8) ? '1 : ((64'h1 << (8 * n)) - 1)))
        << (8 * off);
    add_chunk(r, 1'b1, r.addr[47:6], m, d, 1'b1);
  endfunction

  // ATOMIC commit: the old value is the image's value of the word at this point
  function automatic void atomic_commit(dsy_chunk c, cs_rec_t rec);
    dsy_req r = c.req;
    bit [41:0] h = {rec.line, rec.half};
    int n = atomic_bytes(r.atype);
    int off = r.addr[5:0];
    int w = off / 8;
    bit [511:0] d = img_get(h);
    bit [7:0] p = img_pget(h);
    bit [7:0] u = img_uget(h);
    bit [63:0] cmp = r.beat_data[0][127:64];
    bit [63:0] operand = r.beat_data[0][63:0];
    bit [63:0] keep = (n == 8) ? '1 : ((64'h1 << (8 * n)) - 1);

    if (rec.aop != r.aop || rec.atype != r.atype)
      sb_fail($sformatf("atomic commit carries operation %0d type %0d, request had %0d and %0d",
                        rec.aop, rec.atype, r.aop, r.atype));
    if (rec.cmp != ((r.aop == AOP_CAS) ? (cmp & keep) : 64'h0))
      sb_fail($sformatf("atomic commit compare value %h, request had %h", rec.cmp, cmp & keep));
    for (int b = 0; b < 64; b++)
      if (c.mask[b] && rec.data[b*8+:8] != c.data[b*8+:8])
        sb_fail($sformatf("atomic operand differs from the request at byte %0d", b));

    c.old = (d >> (8 * off)) & 512'(keep);
    c.old_pois = p[w];
    c.old_known = !p[w] && !u[w];
    if (c.old_pois) begin
      st_atomic_poison++;
      return;
    end

    if (atomic_is_fp(r.atype)) begin
      fp_rec_t e;
      bit [47:0] a = r.addr;
      bit clash = 0;
      foreach (fp_words[x])
        if (x != a && overlaps(x, atomic_bytes(fp_words[x]), a, n)) clash = 1;
      if (clash || (fp_words.exists(a) && fp_words[a] != r.atype)) begin
        fp_touch(h, ((64'h1 << n) - 1) << off, 1'b0);
        fp_lost[a] = 1'b1;
      end
      st_fp_atomic++;
      if (!fp_taken.exists(h)) fp_taken[h] = '0;
      if (fp_lost.exists(a) || (!fp_words.exists(a) && u[w] && !fp_taken[h][w])) begin
        fp_lost[a] = 1'b1;
        st_atomic_unknown++;
      end else begin
        if (!fp_words.exists(a)) begin
          e = '{kind: "W", addr: a, atype: r.atype, aop: 0, operand: 0, value: c.old, filled: 1};
          fp_log.push_back(e);
          fp_words[a] = r.atype;
        end
        e = '{kind: "A", addr: a, atype: r.atype, aop: r.aop, operand: operand & keep, value: 0,
              filled: 0};
        c.fp_index = fp_log.size();
        fp_log.push_back(e);
      end
      c.old_known = 0;
      u[w] = 1'b1;
      img_unk[h] = u;
      if (mnt_snap.exists(h)) mnt_rewritten[h] |= c.mask;
      if (!fp_taken.exists(h)) fp_taken[h] = '0;
      fp_taken[h][w] = 1'b1;
      return;
    end

    st_int_atomic++;
    if (!c.old_known) begin
      fp_touch(h, c.mask, 1'b0);
      return;
    end
    atomic_seen[r.aop][r.atype]++;
    img_write(h, c.mask,
              512'(atomic_int_apply(r.aop, n, c.old, operand, cmp)) << (8 * off));
    img_hist[h].push_back($sformatf("%0d: atomic %0d src %0d mask %h", rec.cyc, r.aop, c.src,
                                    c.mask));
  endfunction

  // The one response beat of a well-formed atomic
  function automatic void atomic_rsp(dsy_req r, cp_rsp_t beats[$], string who);
    dsy_chunk c = r.chunks[0];
    int n = atomic_bytes(r.atype);
    bit [255:0] above = beats[0].data >> (8 * n);
    if (c.done && c.outcome == CS_ERROR) begin
      if (beats.size() != 1 || beats[0].status != RSP_ERR)
        sb_fail($sformatf("%s: atomic committed as ERROR, answered with status %0d", who,
                          beats[0].status));
      r.rsp_err = 1;
      return;
    end
    if (!c.done || c.outcome != CS_ATOMIC)
      sb_fail($sformatf("%s: atomic answered without an ATOMIC commit (outcome %0d)", who,
                        c.done ? c.outcome : -1));
    if (beats.size() != 1) sb_fail($sformatf("%s: atomic response of %0d beats", who,
                                             beats.size()));
    if (c.old_pois) begin
      if (beats[0].status != RSP_POISON)
        sb_fail($sformatf("%s: atomic on a poisoned word answered with status %0d", who,
                          beats[0].status));
      return;
    end
    if (beats[0].status == RSP_ERR)
      sb_fail($sformatf("%s: well-formed atomic answered ERR", who));
    if (!c.old_known && c.fp_index < 0) return;
    if (beats[0].status != RSP_OK)
      sb_fail($sformatf("%s: atomic on a clean word answered with status %0d", who,
                        beats[0].status));
    if (above != 0) sb_fail($sformatf("%s: atomic response has bits set above the operand", who));
    if (c.fp_index >= 0) begin
      fp_log[c.fp_index].value  = 64'(beats[0].data);
      fp_log[c.fp_index].filled = 1;
    end else if (64'(beats[0].data) != c.old)
      sb_fail($sformatf("%s: atomic %0d returned %h, expected old value %h", who, r.aop,
                        64'(beats[0].data), c.old));
  endfunction

  function automatic string hex_of(bit [63:0] v, int digits);
    string s = "";
    for (int i = digits - 1; i >= 0; i--) s = {s, $sformatf("%h", v[i*4+:4])};
    return s;
  endfunction

  // Write the replay log, with the final values read back by the test
  function automatic bit fp_log_write(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("cannot open %s", path);
      return 0;
    end
    foreach (fp_log[i]) begin
      fp_rec_t e = fp_log[i];
      int digits = 2 * atomic_bytes(e.atype);
      case (e.kind)
        "W": $fwrite(fd, "W %h %0d %s\n", e.addr, e.atype, hex_of(e.value, digits));
        "A": begin
          if (!e.filled) begin
            $fclose(fd);
            $display("atomic %0d on %h has no response", i, e.addr);
            return 0;
          end
          $fwrite(fd, "A %h %0d %s %s\n", e.addr, e.aop, hex_of(e.operand, digits),
                  hex_of(e.value, digits));
        end
        default: $fwrite(fd, "F %h %s\n", e.addr, hex_of(e.value, digits));
      endcase
    end
    $fclose(fd);
    return 1;
  endfunction
