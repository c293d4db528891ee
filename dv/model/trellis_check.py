#!/usr/bin/env python3
"""Check the model's integer trellis on 4x4 luma blocks against a second implementation.

The trellis below is written again from the coding specification, for one 4x4
luma block with flat weights (one group, so no coded-group rates and no
group-zero branch). It reads the blocks that trellis_check prints and reports
every block whose levels differ.
"""

import sys

QS=[[26214,23302,20560,18396,16384,14564],[18396,16384,14564,13107,11651,10280]]
AA=[[40,45,51,57,64,72],[57,64,72,80,90,102]]
C0=[0,1,2,3,3,4,5,6,7,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,25,26,27,29,30,31,33,34,36,37,39,41,42,44,46,48,50,53,55,57,60,63,65,69,72,75,79,83,88,93,99,106,113,123,134,150,173,224]
C1=C0[::-1]
TR=[[0,2],[2,0],[1,3],[3,1]]
GI=[0,1,2,3,4,4,5,5,6,6,6,6,7,7,7,7]
SCAN=[(x,d-x) for d in range(7) for x in range(4) if 0<=d-x<4]
def rice_len(v,m):
    if (v>>m)<6: return (v>>m)+1+m
    v-=6<<m; k=m+1; n=6
    while v>=(1<<k): n+=1; v-=1<<k; k+=1
    return n+1+k
def R(v): return 0 if v<7 else 1 if v<14 else 2 if v<28 else 3
def p1(a): return a if a<=3 else 4+(a&1)
def trellis(c, B, QP, pq):
    bit=lambda ctx,b: (C1 if b else C0)[pq[ctx]]
    p,m=QP//6,QP%6; sh=41+p-B-2
    thr=(1<<sh)-(171<<(sh-9)); recip=(131072+16)//32
    if not any(abs(v)*recip*QS[0][m]>=thr for v in c): return [0]*16
    q1=QP+1; pp,mm=q1//6,q1%6; sh1=41+pp-B-2; b=B+2-4
    e=2*pp+12-2*b; a2=AA[0][mm]**2
    Lam = a2<<e if e>=0 else (a2+(1<<(-e-1)))>>(-e)
    cost=lambda r:(Lam*r)>>10
    cv=[c[x+4*y] for (x,y) in SCAN]
    def qa(n,k):
        z=(2*abs(cv[n])*QS[0][mm]*recip)>>sh1
        lim=32767 if cv[n]>=0 else 32768
        return min((z+k)>>1, lim-1)
    def v(n,k,r):
        a=qa(n,k); return a if (a&1)==r else a+1
    def D(n,s,a):
        if a==0: return cv[n]**2
        qs=2*a-(s>>1)
        if cv[n]<0: qs=-qs
        t=(16*(AA[0][mm]<<pp)*qs+((1<<b)>>1))>>b
        t=max(-32768,min(32767,t))
        return (cv[n]-t)**2
    def sums(lag,n,t):
        x,y=SCAN[n]; P=Z=A=0
        for dx,dy in ((1,0),(2,0),(0,1),(0,2),(1,1)):
            tx,ty=x+dx,y+dy
            if tx>3 or ty>3: continue
            tn=SCAN.index((tx,ty))
            if (15-tn)//2 > t-2: continue
            a=abs(lag['lev'][tn]) if lag else 0
            P+=p1(a); Z+=a>0; A+=min(a,15)
        return P,Z,A
    def rate(n,s,a,last,pass3,P,Z,A):
        x,y=SCAN[n]; d=x+y
        if pass3:
            mr=R(A); pos0=(1 if s<2 else 2)<<mr
            val=pos0 if a==0 else a-1 if a<=pos0 else a
            return 32*(rice_len(val,mr)+(a>0))
        r=0
        if not last:
            fs=min(3,(1+P)>>1); t=max(0,s-1)
            r+=bit(12*t+fs+(8 if d<2 else 4 if d<5 else 0), a!=0)
        if a==0: return r
        o=0 if last else min(4,P-Z)+(16 if d==0 else 11 if d<3 else 6 if d<10 else 1)
        r+=bit(128+o,a>1)+32
        if a>1: r+=bit(160+o,(a-2)&1)+bit(192+o,a>3)
        if a>3: r+=32*rice_len((a-4)>>1,R(A-20))
        return r
    def lastrate(n):
        x,y=SCAN[n]; r=0
        for val,base in ((x,256),(y,279)):
            pre=GI[val]
            for i in range(pre): r+=bit(base+i,1)
            if pre<3: r+=bit(base+pre,0)
        return r+bit(306,1)
    def bins(rem,a,last):
        if rem<4: return 0
        return (0 if last else 1)+(a>=1)+2*(a>=2)
    rem0=28
    live={}; hist=[]; MU=0
    for t in range(8):
        na,nb=15-2*t,14-2*t
        best={}
        def offer(e,val,path):
            if e not in best or val<best[e][0]: best[e]=(val,path)
        for s in range(4):
            if s not in live: continue
            Ms,path=live[s]
            lag = hist[t-2].get(s) if t>=2 else None
            lagp = lag[1] if lag else {'lev':[0]*16,'rem':rem0}
            base=lagp['rem']-8
            for r1 in (0,1):
                sb=TR[s][r1]
                Pa=sums(lagp,na,t); Pb=sums(lagp,nb,t)
                def choose(n,st,r,ps,p3):
                    if r==1:
                        a=v(n,st>>1,1); return a, D(n,st,a)+cost(rate(n,st,a,False,p3,*ps))
                    a=v(n,st>>1,0); z0=D(n,st,0)+cost(rate(n,st,0,False,p3,*ps))
                    if a==0: return 0,z0
                    za=D(n,st,a)+cost(rate(n,st,a,False,p3,*ps))
                    return (a,za) if za<z0 else (0,z0)
                la,va=choose(na,s,r1,Pa,base<4)
                for r2 in (0,1):
                    lb,vb=choose(nb,sb,r2,Pb,base-4<4)
                    e=TR[sb][r2]
                    np_={'lev':list(path['lev']),'rem':path['rem'],'last':path['last']}
                    for n,a in ((na,la),(nb,lb)):
                        np_['rem']-=bins(np_['rem'],a,False); np_['lev'][n]=a if cv[n]>=0 else -a
                    offer(e,Ms+va+vb,np_)
        zero={'lev':[0]*16,'rem':rem0}
        for e in range(4):
            r1=e&1; sb=TR[0][r1]; r2=0 if TR[sb][0]==e else 1
            la=v(na,0,r1)
            if la==0: continue
            val=MU+D(na,0,la)+cost(rate(na,0,la,True,False,0,0,0))+cost(lastrate(na))
            Pb=sums(zero,nb,t)
            if r2==1:
                lb=v(nb,sb>>1,1); vb=D(nb,sb,lb)+cost(rate(nb,sb,lb,False,rem0-12<4,*Pb))
            else:
                a=v(nb,sb>>1,0); z0=D(nb,sb,0)+cost(rate(nb,sb,0,False,rem0-12<4,*Pb))
                if a==0: lb,vb=0,z0
                else:
                    za=D(nb,sb,a)+cost(rate(nb,sb,a,False,rem0-12<4,*Pb))
                    lb,vb=(a,za) if za<z0 else (0,z0)
            np_={'lev':[0]*16,'rem':rem0,'last':na}
            np_['rem']-=bins(np_['rem'],la,True); np_['lev'][na]=la if cv[na]>=0 else -la
            np_['rem']-=bins(np_['rem'],lb,False); np_['lev'][nb]=lb if cv[nb]>=0 else -lb
            offer(e,val+vb,np_)
        for e in (0,2):
            lb=v(nb,0,e>>1)
            if lb==0: continue
            val=MU+cv[na]**2+D(nb,0,lb)+cost(rate(nb,0,lb,True,False,0,0,0))+cost(lastrate(nb))
            np_={'lev':[0]*16,'rem':rem0,'last':nb}
            np_['rem']-=bins(np_['rem'],lb,True); np_['lev'][nb]=lb if cv[nb]>=0 else -lb
            offer(e,val,np_)
        live={e:best[e] for e in best}
        hist.append(dict(live))
        MU+=cv[na]**2+cv[nb]**2
    cands=[(live[s][0],s) for s in range(4) if s in live]
    zero_val=MU+cost(bit(306,0))
    win=None; wv=None
    for val,s in cands:
        if wv is None or val<wv: win,wv=s,val
    if wv is None or zero_val<wv: return [0]*16
    lev=live[win][1]['lev']; out=[0]*16
    for n,(x,y) in enumerate(SCAN): out[x+4*y]=lev[n]
    return out


def main():
    lines = sys.stdin.read().split("\n")
    pq = [int(word) for word in lines[0].split()]
    blocks = 0
    differ = 0
    for line in lines[1:]:
        values = [int(word) for word in line.split()]
        if not values:
            continue
        depth, qp, coefs, levels = values[0], values[1], values[2:18], values[18:34]
        blocks += 1
        expected = trellis(coefs, depth, qp, pq)
        if expected != levels:
            differ += 1
            if differ <= 5:
                print(f"depth {depth} QP {qp} coefficients {coefs}")
                print(f"  model  {levels}")
                print(f"  second {expected}")
    print(f"trellis_check: {blocks} blocks, {differ} differ")
    return 1 if differ or not blocks else 0


if __name__ == "__main__":
    sys.exit(main())
