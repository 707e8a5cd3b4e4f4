// Header check: the header must compile, then the script compares it with the register tables
#include <unistd.h>

#include <cstdio>

#include "sw/include/dm_tbr_regs.h"

int main() {
  execlp("python3", "python3", "dv/scripts/regs_header.py", "--header", "sw/include/dm_tbr_regs.h",
         "--spec", "doc/spec/registers.rst", "--commands", "doc/spec/commands.rst",
         static_cast<char*>(nullptr));
  std::perror("FAIL: cannot start python3");
  return 1;
}
