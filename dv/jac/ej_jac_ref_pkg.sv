package ej_jac_ref_pkg;

  localparam int N = 16;

  // pairs with |a_pq| below this are skipped
  localparam longint SKIP_LIMIT = 4;

  typedef longint mat_t[N][N];

  // lane and cordic arithmetic

  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1)) - (value < 0 ? 1 : 0)) >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // lane ROTATE, returns the saturation count
  function automatic int lane_rotate(longint x, longint y, longint omc, longint sin_code, bit vsat,
                                     output longint r0, output longint r1);
    longint s0;
    longint s1;
    longint low;
    longint high;
    int sats;
    s0   = (x <<< 19) - x * omc - ((y * sin_code) <<< 2);
    s1   = (y <<< 19) - y * omc + ((x * sin_code) <<< 2);
    r0   = rnd(s0, 19);
    r1   = rnd(s1, 19);
    low  = vsat ? -(64'sd1 <<< 20) : -(64'sd1 <<< 23);
    high = -low - 1;
    sats = 0;
    if (r0 < low || r0 > high) sats++;
    if (r1 < low || r1 > high) sats++;
    r0 = clamp(r0, low, high);
    r1 = clamp(r1, low, high);
    return sats;
  endfunction

  localparam longint ATAN_TABLE[12] = '{
      536870912,
      316933406,
      167458907,
      85004756,
      42667331,
      21354465,
      10679838,
      5340245,
      2670163,
      1335087,
      667544,
      333772
  };

  function automatic int lead(longint value);
    int pos;
    pos = 0;
    for (int b = 0; b < 63; b++) if (value[b]) pos = b;
    return pos;
  endfunction

  function automatic longint seed(int index);
    longint den;
    den = 513 + 2 * index;
    return ((64'sd1 <<< 24) + den) / (2 * den);
  endfunction

  function automatic longint sext24(longint value);
    return {{40{value[23]}}, value[23:0]};
  endfunction

  function automatic void cordic_rotate(longint angle, output longint cos_out,
                                        output longint sin_out);
    longint z;
    longint x;
    longint y;
    longint xn;
    longint zr;
    longint big_x;
    longint big_y;
    longint start;
    z = angle & 64'hFFFFFF;
    start = 163008225;
    if (z[23] != z[22]) begin
      z = z ^ 64'h800000;
      start = -start;
    end
    z = sext24(z) <<< 8;
    x = start;
    y = 0;
    for (int i = 0; i < 12; i++) begin
      if (z >= 0) begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN_TABLE[i];
      end else begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN_TABLE[i];
      end
      x = xn;
    end
    zr = (z * 25736) >>> 17;
    big_x = x >>> 6;
    big_y = y >>> 6;
    cos_out = ((x <<< 21) - big_y * zr + (64'sd1 <<< 26)) >>> 27;
    sin_out = ((y <<< 21) + big_x * zr + (64'sd1 <<< 26)) >>> 27;
  endfunction

  function automatic longint cordic_vector(longint x_in, longint y_in);
    longint x;
    longint y;
    longint z;
    longint xn;
    int p;
    int k;
    longint big_x;
    longint big_y;
    longint r;
    longint px;
    longint py;
    longint d;
    longint f;
    longint g;
    longint zo;
    x = x_in;
    y = y_in;
    if (x < 0) begin
      x = -x;
      y = -y;
    end
    if (x == 0) begin
      if (y > 0) return 64'sd1 <<< 22;
      if (y < 0) return -(64'sd1 <<< 22);
      return 0;
    end
    p = lead(x | (y < 0 ? -y : y));
    x = x <<< (26 - p);
    y = y <<< (26 - p);
    z = 0;
    for (int i = 0; i < 12; i++) begin
      if (y < 0) begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN_TABLE[i];
      end else begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN_TABLE[i];
      end
      x = xn;
    end
    k = (x >= (64'sd1 <<< 28)) ? 0 : (x >= (64'sd1 <<< 27)) ? 1 : 2;
    big_x = (x <<< k) >>> 6;
    big_y = y <<< k;
    r = seed(int'((big_x >>> 14) & 255));
    px = big_x * r;
    py = big_y * r;
    d = ((64'sd1 <<< 36) - 1 - px) >>> 11;
    f = py >>> 14;
    g = f * d;
    zo = ((z <<< 12) + (f + (g >>> 25)) * 10430 + (64'sd1 <<< 19)) >>> 20;
    return sext24(zo);
  endfunction

  // eigensolver

  class jac_ref;
    int m;
    int size;
    int steps;
    mat_t a;
    mat_t v;
    longint omc[8];
    longint sin_code[8];
    int pair_p[8];
    int pair_q[8];
    int sats;
    real drift_bound;
    longint drift;
    real worst_drift_ratio;

    function new(int m_in);
      m = m_in;
      size = m + (m % 2);
      steps = size - 1;
      sats = 0;
      worst_drift_ratio = 0.0;
    endfunction

    function void pairs(int step);
      int up;
      int down;
      pair_p[0] = step;
      pair_q[0] = steps;
      for (int k = 1; k < size / 2; k++) begin
        up = (step + k) % steps;
        down = (step - k + steps) % steps;
        pair_p[k] = (up < down) ? up : down;
        pair_q[k] = (up < down) ? down : up;
      end
    endfunction

    function longint at(int i, int j);
      if (i >= m || j >= m) return 0;
      return a[i][j];
    endfunction

    function void coefficients();
      longint x;
      longint y;
      longint z;
      longint theta;
      longint c;
      longint s;
      int p;
      int q;
      for (int k = 0; k < size / 2; k++) begin
        p = pair_p[k];
        q = pair_q[k];
        omc[k] = 0;
        sin_code[k] = 0;
        if (q >= m || (a[p][q] < 0 ? -a[p][q] : a[p][q]) < SKIP_LIMIT) continue;
        x = clamp(a[q][q] - a[p][p], -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
        y = clamp(2 * a[p][q], -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
        z = cordic_vector(x, y);
        theta = z >>> 1;
        cordic_rotate(theta, c, s);
        sin_code[k] = clamp(rnd(s, 5), -(64'sd1 <<< 17), (64'sd1 <<< 17) - 1);
        omc[k] = clamp(rnd((64'sd1 <<< 22) - c, 3), 0, (64'sd1 <<< 18) - 1);
      end
    endfunction

    // one step, returns the drift of the trace and its bound
    function void step(int index);
      mat_t next;
      longint b[2][2];
      longint r0;
      longint r1;
      int rows[2];
      int cols[2];
      longint trace_before;
      longint trace_after;
      real bound;
      real eps;
      real cosine;
      int sats_before;
      sats_before = sats;
      pairs(index);
      coefficients();
      next = a;
      for (int k = 0; k < size / 2; k++) begin
        for (int l = 0; l < size / 2; l++) begin
          rows = '{pair_p[k], pair_q[k]};
          cols = '{pair_p[l], pair_q[l]};
          for (int r = 0; r < 2; r++) for (int c = 0; c < 2; c++) b[r][c] = at(rows[r], cols[c]);
          for (int pass = 0; pass < 2; pass++) begin
            if ((pass == 0) == (k <= l)) begin
              for (int c = 0; c < 2; c++) begin
                sats += lane_rotate(b[0][c], b[1][c], omc[k], sin_code[k], 0, r0, r1);
                b[0][c] = r0;
                b[1][c] = r1;
              end
            end else begin
              for (int r = 0; r < 2; r++) begin
                sats += lane_rotate(b[r][0], b[r][1], omc[l], sin_code[l], 0, r0, r1);
                b[r][0] = r0;
                b[r][1] = r1;
              end
            end
          end
          if (k == l) begin
            b[0][1] = 0;
            b[1][0] = 0;
          end
          for (int r = 0; r < 2; r++)
          for (int c = 0; c < 2; c++)
          if (rows[r] < m && cols[c] < m) next[rows[r]][cols[c]] = b[r][c];
        end
      end

      // trace drift against its per-step bound
      bound = 0.0;
      for (int k = 0; k < size / 2; k++) begin
        if (omc[k] == 0 && sin_code[k] == 0) continue;
        cosine = 1.0 - real'(omc[k]) / 524288.0;
        eps = cosine * cosine + (real'(sin_code[k]) / 131072.0) ** 2 - 1.0;
        bound += (eps < 0 ? -eps : eps) * real'((a[pair_p[k]][pair_p[k]] < 0 ?
            -a[pair_p[k]][pair_p[k]] : a[pair_p[k]][pair_p[k]]) + (a[pair_q[k]][pair_q[k]] < 0 ?
            -a[pair_q[k]][pair_q[k]] : a[pair_q[k]][pair_q[k]])) + cosine +
            (sin_code[k] < 0 ? -real'(sin_code[k]) : real'(sin_code[k])) / 131072.0 + 1.0;
      end
      trace_before = 0;
      trace_after  = 0;
      for (int i = 0; i < m; i++) begin
        trace_before += a[i][i];
        trace_after += next[i][i];
      end
      drift = trace_after - trace_before;
      // the bound holds only for a step without saturation
      drift_bound = (sats == sats_before) ? bound : 0.0;
      if (drift_bound > 0.0 && real'(drift < 0 ? -drift : drift) / bound > worst_drift_ratio)
        worst_drift_ratio = real'(drift < 0 ? -drift : drift) / bound;
      a = next;

      for (int i = 0; i < m; i++) begin
        for (int k = 0; k < size / 2; k++) begin
          if (pair_q[k] >= m) continue;
          sats += lane_rotate(v[i][pair_p[k]], v[i][pair_q[k]], omc[k], sin_code[k], 1, r0, r1);
          v[i][pair_p[k]] = r0;
          v[i][pair_q[k]] = r1;
        end
      end
    endfunction

    function longint off_norm();
      longint sum;
      sum = 0;
      for (int i = 0; i < m; i++)
      for (int j = 0; j < m; j++) if (i != j) sum += a[i][j] * (a[i][j] >>> 6);
      return sum;
    endfunction

    function longint threshold(longint trace, int exponent);
      longint clamped;
      clamped = (trace > (64'sd1 <<< 22) - 1) ? (64'sd1 <<< 22) - 1 : trace;
      if (2 * exponent >= 63) return 0;
      return (clamped * (clamped >>> 6)) >>> (2 * exponent);
    endfunction

    function void sort(output longint eig[N], output int idx[N]);
      int order[N];
      int tmp;
      for (int i = 0; i < N; i++) begin
        eig[i]   = 0;
        idx[i]   = 0;
        order[i] = i;
      end
      for (int i = 1; i < m; i++) begin
        for (int j = i; j > 0; j--) begin
          if (a[order[j]][order[j]] > a[order[j-1]][order[j-1]]) begin
            tmp = order[j];
            order[j] = order[j-1];
            order[j-1] = tmp;
          end
        end
      end
      for (int i = 0; i < m; i++) begin
        eig[i] = a[order[i]][order[i]];
        idx[i] = order[i];
      end
    endfunction
  endclass

endpackage
