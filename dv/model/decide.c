/* Fine mode decision */
#include "model.h"

void fine_decide(encoder *enc)
{
    rough_only_decide(enc);
}
