  // rotation and Lagrange tables from their formulas, independent of the generated ROMs
  longint rot_cos[RotSteps];
  longint rot_sin[RotSteps];
  longint lagrange[FracSteps][LagrangeTaps];

  function automatic longint round_away(real value);
    return (value < 0.0) ? -longint'($floor(-value + 0.5)) : longint'($floor(value + 0.5));
  endfunction

  // exact quotient rounded half away from zero, for a positive divisor
  function automatic longint divide_away(longint numerator, longint divisor);
    longint magnitude = (numerator < 0) ? -numerator : numerator;
    longint quotient = (2 * magnitude + divisor) / (2 * divisor);
    return (numerator < 0) ? -quotient : quotient;
  endfunction

  function automatic void build_tables();
    for (int k = 0; k < RotSteps; k++) begin
      real angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(RotSteps);
      rot_cos[k] = round_away(32767.0 * $cos(angle));
      rot_sin[k] = round_away(32767.0 * $sin(angle));
    end

    // 16384 L_t(f / 64) in exact integers
    for (longint f = 0; f < FracSteps; f++) begin
      lagrange[f][0] = divide_away(-f * (f - 64) * (f - 128), 96);
      lagrange[f][1] = divide_away((f + 64) * (f - 64) * (f - 128), 32);
      lagrange[f][2] = divide_away(-(f + 64) * f * (f - 128), 32);
      lagrange[f][3] = divide_away((f + 64) * f * (f - 64), 96);
    end
  endfunction
