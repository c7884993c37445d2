/* Reference of the interpolation formulas, one colour channel at a time */
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { MODE_MCA = 1, MODE_STATIC_MED, MODE_DYN_MED, MODE_CASC_MED, MODE_SOFT };
enum { SIDE_BOTH = 0, SIDE_A, SIDE_B };

static int median3(int x, int y, int z)
{
    int v[3] = {x, y, z};
    for (int i = 0; i < 2; i++) {
        for (int j = 0; j < 2 - i; j++) {
            if (v[j] > v[j + 1]) {
                int t = v[j];
                v[j] = v[j + 1];
                v[j + 1] = t;
            }
        }
    }
    return v[1];
}

int fst_ref_bilinear(int p00, int p10, int p01, int p11, int fx, int fy)
{
    long sum = (long)p00 * (16 - fx) * (16 - fy) + (long)p10 * fx * (16 - fy) +
               (long)p01 * (16 - fx) * fy + (long)p11 * fx * fy + 128;
    return (int)(sum >> 8);
}

int fst_ref_lane(int mode, int side, int a, int b, int a0, int b0, int w, int cmf_en)
{
    int m = (a * (256 - w) + b * w + 128) >> 8;
    int stat = median3(a0, b0, m);
    int dyn = median3(a, b, (a0 + b0 + 1) >> 1);

    if (side == SIDE_A) {
        return a;
    }
    if (side == SIDE_B) {
        return b;
    }
    switch (mode) {
    case MODE_STATIC_MED:
        return stat;
    case MODE_DYN_MED:
        return dyn;
    case MODE_CASC_MED:
        return cmf_en ? median3(stat, dyn, m) : dyn;
    case MODE_SOFT: {
        int d = 2 * abs(a - b);
        int k = 256 - (d < 256 ? d : 256);
        int l = (a0 * (256 - w) + b0 * w + 128) >> 8;
        return (m * k + l * (256 - k) + 128) >> 8;
    }
    default:
        return m;
    }
}

int fst_ref_blend(int own, int h, int nh, int v, int nv)
{
    return (own * (8 - nh - nv) + h * nh + v * nv + 4) >> 3;
}

#ifdef __cplusplus
}
#endif
