package tb_image_pkg;

  // Program and data image written by the assembler:
  //   @<hex byte address> <hex byte> ...
  //   D<hex word address> <hex word> ...
  class tb_image;
    logic [7:0] prog[int unsigned];
    logic [15:0] data[int unsigned];
    string errors[$];

    static function void split(string line, ref string words[$]);
      string word;
      words.delete();
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
          if (word.len() != 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(line[i])};
        end
      end
      if (word.len() != 0) words.push_back(word);
    endfunction

    static function bit is_hex(string word);
      if (word.len() == 0) return 0;
      for (int i = 0; i < word.len(); i++) begin
        if (!((word[i] >= "0" && word[i] <= "9") || (word[i] >= "a" && word[i] <= "f") ||
              (word[i] >= "A" && word[i] <= "F")))
          return 0;
      end
      return 1;
    endfunction

    // Returns 0 when the file cannot be read or has a line it does not understand
    function bit read(string path);
      int fd;
      int line_number;
      string line;
      string words[$];
      string head;
      int unsigned addr;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        errors.push_back($sformatf("cannot open %s", path));
        return 0;
      end
      line_number = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        line_number++;
        split(line, words);
        if (words.size() == 0) continue;
        head = words[0];
        if (head.len() < 2 || (head[0] != "@" && head[0] != "D") || !is_hex(
                head.substr(1, head.len() - 1)
            )) begin
          errors.push_back($sformatf("%s:%0d: unparsed line", path, line_number));
          continue;
        end
        addr = head.substr(1, head.len() - 1).atohex();
        for (int i = 1; i < words.size(); i++) begin
          if (!is_hex(words[i])) begin
            errors.push_back($sformatf("%s:%0d: bad value %s", path, line_number, words[i]));
            break;
          end
          if (head[0] == "@") prog[addr+i-1] = 8'(words[i].atohex());
          else data[addr+i-1] = 16'(words[i].atohex());
        end
      end
      $fclose(fd);
      return errors.size() == 0;
    endfunction
  endclass

endpackage
