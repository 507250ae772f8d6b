package tsh_macro_census_pkg;

  typedef enum int unsigned {
    NO_MACRO,
    FAKERAM7_128X64,
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X256,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_32X46,
    FAKERAM_512X8,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKEREGFILE_128X64,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64
  } macro_e;

  string paths[$];
  macro_e kinds[$];

  function automatic void record(string path, macro_e kind);
    paths.push_back(path);
    kinds.push_back(kind);
  endfunction

  function automatic bit under(string path, string scope);
    return path.len() > scope.len() && path.substr(0, scope.len() - 1) == scope &&
        path[scope.len()] == ".";
  endfunction

  // macros of one kind below a scope, or of every kind with NO_MACRO
  function automatic int unsigned count(string scope, macro_e kind);
    int unsigned found = 0;
    foreach (paths[index]) begin
      if (under(paths[index], scope) && (kind == NO_MACRO || kinds[index] == kind)) begin
        found++;
      end
    end
    return found;
  endfunction

endpackage
