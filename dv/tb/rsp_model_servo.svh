// SERVO LOOP
//
// The fixed-point rules of the servo note for one combined offset e in ns x 2^16. A test that
// knows an offset only to within a few nanoseconds asks for both ends of that range: the phase
// and rate terms are monotonic in e, so the results of the two ends bound the true one.

class rsp_model_servo;
  longint kp          = 256;
  longint ki          = 110;
  int     ki_shift    = 0;
  longint phase_limit = 10_000;  // ns
  longint freq_limit  = 219_902_325;  // 200 ppm in units of 2^-40
  longint freq;  // freq_adj of the servo

  // Beyond the phase limit the offset is slewed whole and the integrator is left alone
  function bit beyond_limit(longint e);
    longint limit = phase_limit <<< 16;
    return e > limit || e < -limit;
  endfunction

  // Slew in ns that one offset issues
  function longint slew(longint e);
    longint whole = -(e >>> 16);
    if (beyond_limit(e)) return whole > 64'sd2147483647 ? 64'sd2147483647 :
        whole < -64'sd2147483648 ? -64'sd2147483648 : whole;
    return -((e * kp + (64'sd1 <<< 23)) >>> 24);
  endfunction

  // freq_adj after one offset, from `previous`
  function longint rate(longint previous, longint e);
    longint next;
    if (beyond_limit(e)) return previous;
    next = previous - (((e * ki) >>> 16) <<< ki_shift);
    if (next > freq_limit) next = freq_limit;
    if (next < -freq_limit) next = -freq_limit;
    return next;
  endfunction

  // Takes the offset as the loop does and returns the slew
  function longint take(longint e);
    longint issued = slew(e);
    freq = rate(freq, e);
    return issued;
  endfunction
endclass
