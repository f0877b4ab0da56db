class gq_image;
  string name;
  int words[int][8];  // key 2 * row + half, element k holds word bits 32k+31:32k
  int reg_offset[$];  // protected registers in digest order
  int reg_value[$];
  int digest;
  bit have_digest;

  function new(string name);
    this.name = name;
  endfunction

  // Lines are "row half hex" with byte 0 of the word as the last hex pair.
  function bit load(string directory);
    string path = {directory, "/", name, ".txt"};
    string line;
    string hex;
    int file = $fopen(path, "r");
    int row, half;

    if (file == 0) begin
      gq_log::error($sformatf("weights %s cannot be opened", path));
      return 0;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      logic [255:0] word;
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(
              line, "%d %d %s", row, half, hex
          ) != 3 || hex.len() != 64 || row < 0 || row > 511 || half < 0 || half > 1) begin
        gq_log::error($sformatf("weights %s has a bad line: %s", path, line));
        $fclose(file);
        return 0;
      end
      for (int k = 0; k < 8; k++) begin
        string digits = hex.substr(56 - 8 * k, 63 - 8 * k);
        words[2*row+half][k] = digits.atohex();
      end
    end
    $fclose(file);
    return load_regs({directory, "/", name, ".regs"});
  endfunction

  function bit load_regs(string path);
    string line;
    int file = $fopen(path, "r");
    int offset, value;

    if (file == 0) begin
      gq_log::error($sformatf("register file %s cannot be opened", path));
      return 0;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%h %h", offset, value) != 2) begin
        gq_log::error($sformatf("register file %s has a bad line: %s", path, line));
        $fclose(file);
        return 0;
      end
      if (offset == gq_regs::DIGEST) begin
        digest = value;
        have_digest = 1;
      end else begin
        reg_offset.push_back(offset);
        reg_value.push_back(value);
      end
    end
    $fclose(file);
    return 1;
  endfunction

  function int word_count();
    return words.num();
  endfunction

  // Every weight byte gets its low bit flipped and the head weights change sign, so that
  // every layer of the variant gives different activations.
  function gq_image variant(int n_ch, int n_layers);
    gq_image other = new({name, "_variant"});
    int lanes = 256 / n_ch;
    int constant_rows = 2 * ((4 * n_ch + 63) / 64) + 1;
    int row = 0;
    other.words = words;
    other.reg_offset = reg_offset;
    other.reg_value = reg_value;
    for (int l = 0; l < n_layers; l++) begin
      int inputs = 3 * (l == 0 ? 8 : n_ch);
      int slices = (inputs + lanes - 1) / lanes;
      for (int r = row; r < row + 4 * slices; r++)
      for (int half = 0; half < 2; half++)
      for (int k = 0; k < 8; k++) other.words[2*r+half][k] = words[2*r+half][k] ^ 32'h01010101;
      row += 4 * slices + constant_rows;
    end
    for (int b = 0; b < n_ch; b++) begin
      int k = b / 4;
      int shift = 8 * (b % 4);
      logic [7:0] weight = 8'(words[2*row][k] >> shift);
      weight = -weight;
      other.words[2*row][k] = (words[2*row][k] & ~(32'hFF << shift)) | (32'(weight) << shift);
    end
    return other;
  endfunction
endclass
