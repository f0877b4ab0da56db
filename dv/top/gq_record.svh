class gq_record;
  string name;
  int    cavities;
  int    samples;
  int    iq[];  // (k * cavities + c) * 6 + j for pI, pQ, fI, fQ, rI, rQ

  // CALIBRATION AND EVENTS
  bit    have_calib;
  real   kf[8];
  real   kr[8];
  real   ku[8];
  real   phase_deg[8];
  int    reg_kf[8];
  int    reg_kr[8];
  int    reg_ku[8];
  int    reg_phi[8];
  int    event_cavity[$];
  int    event_precursor[$];
  int    event_collapse[$];

  function new(string name);
    this.name = name;
  endfunction

  // Lines are "k c pI pQ fI fQ rI rQ" after a comment and a "C S" line.
  function bit load(string directory);
    string path = {directory, "/", name, ".txt"};
    string line;
    int file = $fopen(path, "r");
    int fields;
    int header = 0;
    int lines = 0;
    int k, c, v0, v1, v2, v3, v4, v5;

    if (file == 0) begin
      gq_log::error($sformatf("record %s cannot be opened", path));
      return 0;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if (header == 0) begin
        fields = $sscanf(line, "%d %d", cavities, samples);
        if (fields != 2 || cavities < 1 || cavities > 8 || samples < 1) begin
          gq_log::error($sformatf("record %s has a bad header: %s", path, line));
          $fclose(file);
          return 0;
        end
        iq = new[cavities * samples * 6];
        header = 1;
        continue;
      end
      fields = $sscanf(line, "%d %d %d %d %d %d %d %d", k, c, v0, v1, v2, v3, v4, v5);
      if (fields != 8 || k < 0 || k >= samples || c < 0 || c >= cavities) begin
        gq_log::error($sformatf("record %s has a bad line: %s", path, line));
        $fclose(file);
        return 0;
      end
      iq[(k*cavities+c)*6+0] = v0;
      iq[(k*cavities+c)*6+1] = v1;
      iq[(k*cavities+c)*6+2] = v2;
      iq[(k*cavities+c)*6+3] = v3;
      iq[(k*cavities+c)*6+4] = v4;
      iq[(k*cavities+c)*6+5] = v5;
      lines++;
    end
    $fclose(file);
    if (lines != cavities * samples) begin
      gq_log::error($sformatf(
                    "record %s has %0d sample lines, expected %0d", path, lines, cavities * samples
                    ));
      return 0;
    end
    load_calib({directory, "/", name, ".calib"});
    load_events({directory, "/", name, ".events"});
    gq_log::info($sformatf("record %s: %0d cavities, %0d samples", name, cavities, samples));
    return 1;
  endfunction

  // Lines are "cavity kf kr ku probe_forward_deg half_bandwidth_hz CAL_KF CAL_KR CAL_KU PHI_REF".
  function void load_calib(string path);
    string line;
    int file = $fopen(path, "r");
    int c;
    real a, b, u, p, h;
    longint unsigned rf, rr, ru, rp;

    if (file == 0) return;
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(
              line, "%d %f %f %f %f %f %d %d %d %d", c, a, b, u, p, h, rf, rr, ru, rp
          ) != 10 || c < 0 || c > 7 || rf > 'hFFFF_FFFF || rr > 'hFFFF_FFFF || ru > 'hFFFF_FFFF ||
              rp > 'hFFFF) begin
        gq_log::error($sformatf("calibration %s has a bad line: %s", path, line));
        continue;
      end
      kf[c] = a;
      kr[c] = b;
      ku[c] = u;
      phase_deg[c] = p;
      reg_kf[c] = int'(rf);
      reg_kr[c] = int'(rr);
      reg_ku[c] = int'(ru);
      reg_phi[c] = int'(rp);
    end
    $fclose(file);
    have_calib = 1;
  endfunction

  // Lines are "cavity precursor_start_sample collapse_sample".
  function void load_events(string path);
    string line;
    int file = $fopen(path, "r");
    int c, p, q;

    if (file == 0) return;
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%d %d %d", c, p, q) != 3) begin
        gq_log::error($sformatf("events %s has a bad line: %s", path, line));
        continue;
      end
      event_cavity.push_back(c);
      event_precursor.push_back(p);
      event_collapse.push_back(q);
    end
    $fclose(file);
  endfunction

  // CALIBRATION REGISTERS
  // The values the envelope model wrote for the block's registers.
  function int cal_kf(int c);
    return reg_kf[c];
  endfunction

  function int cal_kr(int c);
    return reg_kr[c];
  endfunction

  function int cal_ku(int c);
    return reg_ku[c];
  endfunction

  function int cal_phi(int c);
    return reg_phi[c];
  endfunction

  function int value(int k, int c, int j);
    return iq[(k*cavities+c)*6+j];
  endfunction
endclass
