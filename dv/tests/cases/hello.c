// Console output and a clean exit
#include "lib.h"

int main(void)
{
  printf_lite("hello from %s, %d\n", "lodi", 42);
  return 0;
}
